// Assertions of the bandwidth caps
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_bw_cap_chk
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned NumSc = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [CapWindowW-1:0]                cap_window,
    input logic [  MaxPorts-1:0][CapLinesW-1:0] cap_lines,
    input logic [     NumSc-1:0][ NumPorts-1:0] arb_cap_rd_grant,
    input logic [     NumSc-1:0][ NumPorts-1:0] arb_cap_wr_grant
);

  // Reference window: back-to-back runs of cap_window cycles, the first starting
  // in the cycle after the cap is turned on. A port is checked only while its
  // cap stays as it was when the window started.
  logic [CapWindowW-1:0]                position_q;
  logic [CapWindowW-1:0]                length_q;
  logic [  NumPorts-1:0][CapLinesW-1:0] lines_q;
  logic                                 valid_q;
  logic [  NumPorts-1:0][CapLinesW+1:0] granted_q;
  logic [  NumPorts-1:0][          1:0] granted_now;
  logic                                 window_last;

  assign window_last = valid_q && (position_q == length_q - 1'b1);

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      granted_now[p] = '0;
      for (int s = 0; s < NumSc; s++) begin
        granted_now[p] = granted_now[p] + 2'(arb_cap_rd_grant[s][p] || arb_cap_wr_grant[s][p]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      length_q   <= '0;
      lines_q    <= '0;
      valid_q    <= 1'b0;
      granted_q  <= '0;
    end else if (cap_window == '0) begin
      valid_q <= 1'b0;
    end else if (!valid_q || window_last) begin
      position_q <= '0;
      length_q   <= cap_window;
      valid_q    <= 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        lines_q[p]   <= cap_lines[p];
        granted_q[p] <= '0;
      end
    end else begin
      position_q <= position_q + 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        granted_q[p] <= granted_q[p] + (CapLinesW + 2)'(granted_now[p]);
        if (cap_lines[p] != lines_q[p]) lines_q[p] <= '0;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_cap_lines :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_q && cap_window != '0 && lines_q[p] != '0 && cap_lines[p] == lines_q[p]) |->
        (granted_q[p] + (CapLinesW + 2)'(granted_now[p]) <= (CapLinesW + 2)'(lines_q[p])));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind cmb_bw_cap cmb_bw_cap_chk #(
    .NumPorts(NumPorts),
    .NumSc(NumSc)
) u_bw_cap_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cap_window      (cfg.cap_window),
    .cap_lines       (cfg.cap_lines),
    .arb_cap_rd_grant(arb_cap_rd_grant),
    .arb_cap_wr_grant(arb_cap_wr_grant)
);
