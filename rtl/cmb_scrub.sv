// Patrol scrubber. It walks the line indices below the configured capacity and
// offers each line, as a zero-strobe partial write with QoS 0, to the arbiter
// of the subchannel (2 x channel + subchannel) that the address map gives it.
// After each accepted request it waits the programmed interval, and it counts
// a pass each time it wraps.
module cmb_scrub
  import cmb_pkg::*;
#(
    parameter int unsigned NumSc = 2
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,
    input logic     init_scrub_pause,

    // Requests to the arbiter of every subchannel
    output cmb_port_req_t [NumSc-1:0] scrub_arb_req,
    output logic          [NumSc-1:0] scrub_arb_valid,
    input  logic          [NumSc-1:0] arb_scrub_ready,

    // Status
    output logic [ LineAddrW-1:0] scrub_regs_addr,
    output logic [ScrubPassW-1:0] scrub_regs_pass
);

  // The walk covers the line addresses of the build's AXI address, so line bit
  // 30 exists only in the two-channel build
  localparam int unsigned Channels = NumSc / 2;
  localparam int unsigned WalkW = build_axi_addr_w(Channels) - LineOffsetW;
  localparam int unsigned TargetW = $clog2(NumSc);

  logic [         WalkW-1:0] line_q;
  logic [         WalkW-1:0] line_next;
  logic [    ScrubPassW-1:0] pass_q;
  logic [ScrubIntervalW-1:0] gap_q;
  logic                      mapped_q;
  logic [       TargetW-1:0] target_q;
  logic                      in_range;
  logic                      wrap;
  logic                      restart;
  logic                      offer;
  logic                      accept;

  assign in_range  = (LineAddrW + 1)'(line_q) < cfg.capacity;
  assign line_next = line_q + 1'b1;

  // A capacity past the address range ends the pass at the last line address
  assign wrap      = ((LineAddrW + 1)'(line_next) >= cfg.capacity) || (line_q == '1);

  // A capacity lowered below the walk sends it back to line 0
  assign restart   = !in_range && (line_q != '0);

  // Channel and subchannel masks
  // Bit b of the target is the parity of the line bits under mask b, which
  // follows from the map registers alone: mask 0 from the bit that sc_sel
  // picks and the bits that row_sel picks for the row bits in sc_xor, and,
  // with two channels, mask 1 from ch_sel and ch_xor. The masks are rebuilt
  // one line bit per cycle while traffic is enabled, so they are complete
  // WalkW cycles after traffic is enabled and the map can no longer change.
  localparam int unsigned MaskBitW = $clog2(WalkW);

  logic [MaskBitW-1:0] mask_bit_q;
  logic                mask_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_bit_q   <= '0;
      mask_fresh_q <= 1'b0;
    end else if (!cfg.traffic_enable) begin
      mask_bit_q   <= '0;
      mask_fresh_q <= 1'b0;
    end else begin
      mask_bit_q <= (mask_bit_q == MaskBitW'(WalkW - 1)) ? '0 : mask_bit_q + 1'b1;
      if (mask_bit_q == MaskBitW'(WalkW - 1)) begin
        mask_fresh_q <= 1'b1;
      end
    end
  end

  // Target of the current line
  // The parity is registered, so a new line is offered one cycle after it is
  // loaded at the earliest.
  logic [TargetW-1:0] target;

  for (genvar b = 0; b < TargetW; b++) begin : g_mask
    logic [MapSelW-1:0] base_sel;
    logic [   RowW-1:0] row_xor;
    logic [  WalkW-1:0] mask_q;
    logic               mask_value;

    if (b == 0) begin : g_sc
      assign base_sel = cfg.map.sc_sel;
      assign row_xor  = cfg.map.sc_xor;
    end else begin : g_ch
      assign base_sel = cfg.map.ch_sel;
      assign row_xor  = cfg.map.ch_xor;
    end

    always_comb begin
      mask_value = base_sel == MapSelW'(mask_bit_q);
      for (int i = 0; i < RowW; i++) begin
        mask_value ^= row_xor[i] && (cfg.map.row_sel[i] == MapSelW'(mask_bit_q));
      end
    end

    always_ff @(posedge clk) begin
      if (cfg.traffic_enable) begin
        mask_q[mask_bit_q] <= mask_value;
      end
    end

    assign target[b] = ^(line_q & mask_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
      mapped_q <= 1'b0;
    end else begin
      target_q <= target;
      mapped_q <= !(accept || restart);
    end
  end

  // Offer
  // The power states stop the walk, so a scrub never wakes the DRAM
  assign offer = cfg.scrub_enable && cfg.traffic_enable && !init_scrub_pause && mask_fresh_q &&
      in_range && mapped_q && (gap_q == '0);

  always_comb begin
    for (int s = 0; s < NumSc; s++) begin
      scrub_arb_valid[s]       = offer && (target_q == TargetW'(s));
      scrub_arb_req[s]         = '0;
      scrub_arb_req[s].write   = 1'b1;
      scrub_arb_req[s].partial = 1'b1;
      scrub_arb_req[s].scrub   = 1'b1;
      scrub_arb_req[s].line    = LineAddrW'(line_q);
    end
  end

  assign accept = |(scrub_arb_valid & arb_scrub_ready);

  // Walk, pass count and interval
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
      pass_q <= '0;
    end else if (accept) begin
      line_q <= wrap ? '0 : line_next;
      if (wrap) begin
        pass_q <= pass_q + 1'b1;
      end
    end else if (restart) begin
      line_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (accept) begin
      gap_q <= (cfg.scrub_interval == '0) ? '0 : cfg.scrub_interval - 1'b1;
    end else if ((gap_q != '0) && !init_scrub_pause) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  assign scrub_regs_addr = LineAddrW'(line_q);
  assign scrub_regs_pass = pass_q;

  // Only the capacity, map and scrub fields of the configuration are read
  logic unused_bits;
  assign unused_bits = ^cfg;

endmodule
