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
    input logic [     NumSc-1:0][ NumPorts-1:0] arb_cap_wr_grant,
    input logic [     NumSc-1:0][ NumPorts-1:0] arb_cap_turn,
    input logic [     NumSc-1:0][ NumPorts-1:0] cap_arb_capped
);

  localparam int unsigned CountW = $clog2(NumSc + 1);
  localparam int unsigned GrantedW = CapLinesW + 2;
  localparam int unsigned PhaseW = $clog2(NumSc);

  // Reference window: back-to-back runs of cap_window cycles, the first starting
  // in the cycle after the cap is turned on. A port is checked only while its
  // cap stays as it was when the window started.
  logic [CapWindowW-1:0]                position_q;
  logic [CapWindowW-1:0]                length_q;
  logic [  NumPorts-1:0][CapLinesW-1:0] lines_q;
  logic                                 valid_q;
  logic [    PhaseW-1:0]                phase_q;
  logic [  NumPorts-1:0][ GrantedW-1:0] granted_q;
  logic [  NumPorts-1:0][   CountW-1:0] granted_now;
  logic                                 window_last;

  assign window_last = valid_q && (position_q == length_q - 1'b1);

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      granted_now[p] = '0;
      for (int s = 0; s < NumSc; s++) begin
        granted_now[p] += CountW'(arb_cap_rd_grant[s][p] || arb_cap_wr_grant[s][p]);
      end
    end
  end

  // The phase counts windows since the cap was turned on, modulo NumSc
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      length_q   <= '0;
      lines_q    <= '0;
      valid_q    <= 1'b0;
      phase_q    <= '0;
      granted_q  <= '0;
    end else if (cap_window == '0) begin
      valid_q <= 1'b0;
    end else if (!valid_q || window_last) begin
      position_q <= '0;
      length_q   <= cap_window;
      valid_q    <= 1'b1;
      phase_q    <= valid_q ? phase_q + 1'b1 : '0;
      for (int p = 0; p < NumPorts; p++) begin
        lines_q[p]   <= cap_lines[p];
        granted_q[p] <= '0;
      end
    end else begin
      position_q <= position_q + 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        granted_q[p] <= granted_q[p] + GrantedW'(granted_now[p]);
        if (cap_lines[p] != lines_q[p]) lines_q[p] <= '0;
      end
    end
  end

  // Turns and cap of the last cycle, from which the unit made this cycle's flags
  logic [NumSc-1:0][NumPorts-1:0] turn_q;
  logic [NumPorts-1:0] cap_off_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q    <= '0;
      cap_off_q <= '1;
    end else begin
      turn_q <= arb_cap_turn;
      for (int p = 0; p < NumPorts; p++) begin
        cap_off_q[p] <= (cap_window == '0) || (cap_lines[p] == '0);
      end
    end
  end

  // Each arbiter grants at most one head per cycle
  for (genvar s = 0; s < NumSc; s++) begin : g_sc
    a_one_grant_per_arbiter :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {arb_cap_rd_grant[s], arb_cap_wr_grant[s]}
    ));
  end

  // The window never overshoots, whatever the number of arbiters
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_cap_lines :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_q && cap_window != '0 && lines_q[p] != '0 && cap_lines[p] == lines_q[p]) |->
        (granted_q[p] + GrantedW'(granted_now[p]) <= GrantedW'(lines_q[p])));
  end

  // Arbiters allowed to grant each port
  // Cycle j of window k has rotation position (k + j) mod NumSc. With L lines
  // left and K arbiters that held the port's turn in the last cycle, an arbiter
  // with the turn may grant when fewer than L other turn arbiters lie nearer the
  // rotation position, and any other at a distance below L - K. The
  // flags were registered a cycle earlier, so lines_q standing means the cap
  // they were made from is lines_q.
  int rotation;

  assign rotation = (int'(phase_q) + int'(position_q)) % int'(NumSc);

  for (genvar p = 0; p < NumPorts; p++) begin : g_rotation_port
    int left;
    int turns;

    assign left = int'(lines_q[p]) - int'(granted_q[p]);

    always_comb begin
      turns = 0;
      for (int s = 0; s < NumSc; s++) turns += int'(turn_q[s][p]);
    end

    for (genvar s = 0; s < NumSc; s++) begin : g_rotation_sc
      int   distance;
      int   nearer;
      logic allowed;

      assign distance = (s + int'(NumSc) - rotation) % int'(NumSc);

      always_comb begin
        nearer = 0;
        for (int t = 0; t < NumSc; t++) begin
          if (turn_q[t][p] && (t + int'(NumSc) - rotation) % int'(NumSc) < distance) nearer++;
        end
        if (left >= int'(NumSc)) allowed = 1'b1;
        else if (left <= 0) allowed = 1'b0;
        else if (turn_q[s][p]) allowed = nearer < left;
        else allowed = distance < left - turns;
      end

      a_allowed_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          (valid_q && lines_q[p] != '0) |-> (cap_arb_capped[s][p] == !allowed));

      a_cap_off :
      assert property (@(posedge clk) disable iff (!rst_n) cap_off_q[p] |-> !cap_arb_capped[s][p]);

      a_capped_not_granted :
      assert property (@(posedge clk) disable iff (!rst_n)
          cap_arb_capped[s][p] |-> !arb_cap_rd_grant[s][p] && !arb_cap_wr_grant[s][p]);
    end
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
    .arb_cap_wr_grant(arb_cap_wr_grant),
    .arb_cap_turn    (arb_cap_turn),
    .cap_arb_capped  (cap_arb_capped)
);
