// Patrol scrubber. It walks the line indices below the configured capacity and
// offers each line, as a zero-strobe partial write with QoS 0, to the arbiter
// of the subchannel that the address map gives it. After each accepted request
// it waits the programmed interval, and it counts a pass each time it wraps.
module cmb_scrub
  import cmb_pkg::*;
#(
    parameter int unsigned NumSc = 2
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,
    input logic     init_scrub_pause,

    // Requests to the arbiters of both subchannels
    output cmb_port_req_t [NumSc-1:0] scrub_arb_req,
    output logic          [NumSc-1:0] scrub_arb_valid,
    input  logic          [NumSc-1:0] arb_scrub_ready,

    // Status
    output logic [ LineAddrW-1:0] scrub_regs_addr,
    output logic [ScrubPassW-1:0] scrub_regs_pass
);

  logic [     LineAddrW-1:0] line_q;
  logic [     LineAddrW-1:0] line_next;
  logic [    ScrubPassW-1:0] pass_q;
  logic [ScrubIntervalW-1:0] gap_q;
  logic                      mapped_q;
  logic                      sc_q;
  logic                      in_range;
  logic                      wrap;
  logic                      restart;
  logic                      offer;
  logic                      accept;

  assign in_range  = {1'b0, line_q} < cfg.capacity;
  assign line_next = line_q + 1'b1;
  assign wrap      = {1'b0, line_next} >= cfg.capacity;

  // A capacity lowered below the walk sends it back to line 0
  assign restart   = !in_range && (line_q != '0);

  // Subchannel mask
  // The subchannel bit of a line is the parity of the line bits in a mask that
  // follows from the map registers alone: the bit that sc_sel picks and the
  // bits that row_sel picks for the row bits in sc_xor. The mask is rebuilt one
  // line bit per cycle while traffic is enabled, so it is complete
  // LineAddrW cycles after traffic is enabled and the map can no longer change.
  localparam int unsigned MaskBitW = $clog2(LineAddrW);

  logic [LineAddrW-1:0] sc_mask_q;
  logic [ MaskBitW-1:0] mask_bit_q;
  logic                 mask_fresh_q;
  logic                 mask_value;

  always_comb begin
    mask_value = cfg.map.sc_sel == MapSelW'(mask_bit_q);
    for (int i = 0; i < RowW; i++) begin
      mask_value ^= cfg.map.sc_xor[i] && (cfg.map.row_sel[i] == MapSelW'(mask_bit_q));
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
      mask_bit_q <= (mask_bit_q == MaskBitW'(LineAddrW - 1)) ? '0 : mask_bit_q + 1'b1;
      if (mask_bit_q == MaskBitW'(LineAddrW - 1)) begin
        mask_fresh_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cfg.traffic_enable) begin
      sc_mask_q[mask_bit_q] <= mask_value;
    end
  end

  // Subchannel of the current line
  // The parity is registered, so a new line is offered one cycle after it is
  // loaded at the earliest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_q     <= 1'b0;
      mapped_q <= 1'b0;
    end else begin
      sc_q     <= ^(line_q & sc_mask_q);
      mapped_q <= !(accept || restart);
    end
  end

  // Offer
  // The power states stop the walk, so a scrub never wakes the DRAM
  assign offer = cfg.scrub_enable && cfg.traffic_enable && !init_scrub_pause && mask_fresh_q &&
      in_range && mapped_q && (gap_q == '0);

  always_comb begin
    for (int s = 0; s < NumSc; s++) begin
      scrub_arb_valid[s]       = offer && (sc_q == s[0]);
      scrub_arb_req[s]         = '0;
      scrub_arb_req[s].write   = 1'b1;
      scrub_arb_req[s].partial = 1'b1;
      scrub_arb_req[s].scrub   = 1'b1;
      scrub_arb_req[s].line    = line_q;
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

  assign scrub_regs_addr = line_q;
  assign scrub_regs_pass = pass_q;

  // Only the capacity, map and scrub fields of the configuration are read
  logic unused_bits;
  assign unused_bits = ^cfg;

endmodule
