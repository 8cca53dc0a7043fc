// Per-port bandwidth caps over both subchannels. Each port's grants from the two
// arbiters are counted in back-to-back windows of cap_window cycles, and a port
// that has had its cap_lines is held off both arbiters until the window ends.
module cmb_bw_cap
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned NumSc    = 2
) (
    input logic     clk,
    input logic     rst_n,
    // Only the cap fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [1:0] cycle_count,

    // Grants of both arbiters
    input logic [NumSc-1:0][NumPorts-1:0] arb_cap_rd_grant,
    input logic [NumSc-1:0][NumPorts-1:0] arb_cap_wr_grant,

    // Ports each arbiter must not grant in the next cycle
    output logic [NumSc-1:0][NumPorts-1:0] cap_arb_capped
);

  localparam int unsigned UsedW = CapLinesW + 1;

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

  // Lines per port in the current window
  // Both arbiters can grant one port in the same cycle. When one line is left,
  // only the subchannel matching the next cycle's parity may take it, so the
  // window never overshoots and a cap of one line still serves both.
  logic [NumPorts-1:0][CapLinesW-1:0] used_q;
  logic [NumPorts-1:0][CapLinesW-1:0] used_d;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [UsedW-1:0] sum;
      sum = {1'b0, used_q[p]};
      for (int s = 0; s < NumSc; s++) begin
        sum = sum + UsedW'(arb_cap_rd_grant[s][p] || arb_cap_wr_grant[s][p]);
      end
      if (!window_on || window_end) used_d[p] = '0;
      else if (sum[UsedW-1]) used_d[p] = '1;
      else used_d[p] = sum[CapLinesW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) used_q <= '0;
    else used_q <= used_d;
  end

  // Capped flags of the next cycle
  logic [NumSc-1:0][NumPorts-1:0] capped_d;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic cap_on;
      logic full;
      logic last;
      cap_on = window_on && (cfg.cap_lines[p] != '0);
      full   = (used_d[p] >= cfg.cap_lines[p]);
      last   = (used_d[p] == cfg.cap_lines[p] - 1'b1);
      for (int s = 0; s < NumSc; s++) begin
        capped_d[s][p] = cap_on && (full || (last && (s[0] == cycle_count[0])));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_arb_capped <= '0;
    else cap_arb_capped <= capped_d;
  end

endmodule
