// Per-port bandwidth caps over every subchannel. Each port's grants from all
// arbiters are counted in back-to-back windows of cap_window cycles, and a port
// that has had its cap_lines is held off every arbiter until the window ends.
// When fewer lines are left than there are arbiters, only as many arbiters as
// lines may grant the port, taken in an order that rotates every cycle. A port
// with no lines left is also flagged on its own, for the arbiters' aging turn.
module cmb_bw_cap
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned NumSc    = 2
) (
    input logic           clk,
    input logic           rst_n,
    // Only the cap fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t       cfg,
    // Two subchannels rotate on bit 0 alone
    input logic     [1:0] cycle_count,
    /* verilator lint_on UNUSEDSIGNAL */

    // Grants of every arbiter
    input logic [NumSc-1:0][NumPorts-1:0] arb_cap_rd_grant,
    input logic [NumSc-1:0][NumPorts-1:0] arb_cap_wr_grant,

    // Ports each arbiter must not grant in the next cycle, and ports with no
    // lines left in the window
    output logic [   NumSc-1:0][NumPorts-1:0] cap_arb_capped,
    output logic [NumPorts-1:0]               cap_arb_spent
);

  localparam int unsigned UsedW = CapLinesW + 1;
  localparam int unsigned RotW = $clog2(NumSc);
  localparam int unsigned LeftW = CapLinesW + 2;

  // The rotation follows the cycle count, so it needs a power of two up to four
  if (NumSc != 2 && NumSc != 4) begin : g_bad_sc
    $error("cmb_bw_cap: NumSc must be 2 or 4");
  end

  // Window
  // A zero count means the last cycle of a window, so a window starts in the
  // cycle after the cap is turned on and a new length applies at the next one.
  logic                  window_on;
  logic [CapWindowW-1:0] window_left_q;
  logic                  window_end;

  assign window_on  = (cfg.cap_window != '0);
  assign window_end = (window_left_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_left_q <= '0;
    else if (!window_on) window_left_q <= '0;
    else if (window_end) window_left_q <= cfg.cap_window - 1'b1;
    else window_left_q <= window_left_q - 1'b1;
  end

  // Rotation
  // Arbiter s may take one of the last L lines of a window in a cycle whose
  // count is c when (s - c) mod NumSc < L. The flags are registered, so they
  // are made here for the next count.
  logic [RotW-1:0] rotation_next;

  assign rotation_next = cycle_count[RotW-1:0] + 1'b1;

  // Lines per port in the current window, and the flags of the next cycle
  logic [NumPorts-1:0][CapLinesW-1:0] used_q;
  logic [NumPorts-1:0][CapLinesW-1:0] used_d;
  logic [   NumSc-1:0][ NumPorts-1:0] capped_d;
  logic [NumPorts-1:0]                spent_d;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [UsedW-1:0] sum;
      logic signed [LeftW-1:0] left;
      logic cap_on;

      sum = {1'b0, used_q[p]};
      for (int s = 0; s < NumSc; s++) begin
        sum = sum + UsedW'(arb_cap_rd_grant[s][p] || arb_cap_wr_grant[s][p]);
      end
      if (!window_on || window_end) used_d[p] = '0;
      else if (sum[UsedW-1]) used_d[p] = '1;
      else used_d[p] = sum[CapLinesW-1:0];

      cap_on = window_on && (cfg.cap_lines[p] != '0);
      left = LeftW'(cfg.cap_lines[p]) - LeftW'(used_d[p]);
      spent_d[p] = cap_on && (left <= 0);
      for (int s = 0; s < NumSc; s++) begin
        logic [RotW-1:0] distance;
        distance       = RotW'(s) - rotation_next;
        capped_d[s][p] = cap_on && !(left > $signed(LeftW'(distance)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) used_q <= '0;
    else used_q <= used_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_arb_capped <= '0;
    else cap_arb_capped <= capped_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_arb_spent <= '0;
    else cap_arb_spent <= spent_d;
  end

endmodule
