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
  // The subchannel bit of a line is the parity of the line bits in a mask that
  // follows from the map registers alone: the bit that sc_sel picks and the
  // bits that row_sel picks for the row bits in sc_xor. The channel bit has its
  // own mask from ch_sel and ch_xor. The masks are rebuilt one line bit per
  // cycle while traffic is enabled, so they are complete WalkW cycles after
  // traffic is enabled and the map can no longer change.
  localparam int unsigned MaskBitW = $clog2(WalkW);

  logic [   WalkW-1:0] sc_mask_q;
  logic [MaskBitW-1:0] mask_bit_q;
  logic                mask_fresh_q;
  logic                sc_mask_value;

  always_comb begin
    sc_mask_value = cfg.map.sc_sel == MapSelW'(mask_bit_q);
    for (int i = 0; i < RowW; i++) begin
      sc_mask_value ^= cfg.map.sc_xor[i] && (cfg.map.row_sel[i] == MapSelW'(mask_bit_q));
    end
  end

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

  always_ff @(posedge clk) begin
    if (cfg.traffic_enable) begin
      sc_mask_q[mask_bit_q] <= sc_mask_value;
    end
  end

  // Subchannel of the current line
  // The parity is registered, so a new line is offered one cycle after it is
  // loaded at the earliest.
  logic [TargetW-1:0] target;

  if (NumSc > 2) begin : g_channel
    logic [WalkW-1:0] ch_mask_q;
    logic             ch_mask_value;

    always_comb begin
      ch_mask_value = cfg.map.ch_sel == MapSelW'(mask_bit_q);
      for (int i = 0; i < RowW; i++) begin
        ch_mask_value ^= cfg.map.ch_xor[i] && (cfg.map.row_sel[i] == MapSelW'(mask_bit_q));
      end
    end

    always_ff @(posedge clk) begin
      if (cfg.traffic_enable) begin
        ch_mask_q[mask_bit_q] <= ch_mask_value;
      end
    end

    assign target = {^(line_q & ch_mask_q), ^(line_q & sc_mask_q)};
  end else begin : g_one_channel
    assign target = ^(line_q & sc_mask_q);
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
