// Formal harness of the bandwidth caps with four arbiters and a short window
module cmb_bw_cap_prove
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts  = 2,
    parameter int unsigned NumSc     = 4,
    parameter int unsigned WindowMax = 63
) (
    input logic clk,

    input logic [CapWindowW-1:0]                cap_window,
    input logic [  NumPorts-1:0][CapLinesW-1:0] cap_lines,
    input logic [     NumSc-1:0][ NumPorts-1:0] rd_grant,
    input logic [     NumSc-1:0][ NumPorts-1:0] wr_grant,
    input logic [     NumSc-1:0][ NumPorts-1:0] turn
);

  localparam int unsigned CountW = $clog2(NumSc + 1);
  localparam int unsigned GrantedW = CapLinesW + 2;
  localparam int unsigned RotW = $clog2(NumSc);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Only the cap fields are driven; they may change in any cycle
  cmb_cfg_t cfg;

  always_comb begin
    cfg            = '0;
    cfg.cap_window = cap_window;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.cap_lines[p] = cap_lines[p];
    end
  end

  logic [NumSc-1:0][NumPorts-1:0] capped;

  cmb_bw_cap #(
      .NumPorts(NumPorts),
      .NumSc   (NumSc)
  ) u_bw_cap (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .arb_cap_rd_grant(rd_grant),
      .arb_cap_wr_grant(wr_grant),
      .arb_cap_turn    (turn),
      .cap_arb_capped  (capped)
  );

  // Arbiters: at most one grant each per cycle, never of a capped port. The
  // turns are free.
  always_comb begin
    assume (cap_window <= CapWindowW'(WindowMax));
    for (int s = 0; s < NumSc; s++) begin
      logic [2*NumPorts-1:0] heads;
      heads = {rd_grant[s], wr_grant[s]};
      assume ((heads & (heads - 1'b1)) == '0);
      assume (((rd_grant[s] | wr_grant[s]) & capped[s]) == '0);
    end
  end

  // Reference window, as in the checker: back-to-back runs of cap_window
  // cycles, a port checked only while its cap stays as the window found it. The
  // phase is the window's index since the cap was turned on, modulo NumSc.
  logic [CapWindowW-1:0]                position_q;
  logic [CapWindowW-1:0]                length_q;
  logic [  NumPorts-1:0][CapLinesW-1:0] lines_q;
  logic                                 valid_q;
  logic [      RotW-1:0]                phase_q;
  logic [  NumPorts-1:0][ GrantedW-1:0] granted_q;
  logic [  NumPorts-1:0][   CountW-1:0] granted_now;
  logic                                 window_last;

  assign window_last = valid_q && (position_q == length_q - 1'b1);

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      granted_now[p] = '0;
      for (int s = 0; s < NumSc; s++) begin
        granted_now[p] += CountW'(rd_grant[s][p] || wr_grant[s][p]);
      end
    end
  end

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
      turn_q <= turn;
      for (int p = 0; p < NumPorts; p++) begin
        cap_off_q[p] <= (cap_window == '0) || (cap_lines[p] == '0);
      end
    end
  end

  // Rotation position of this cycle, (k + j) mod NumSc in cycle j of window k
  logic [RotW-1:0] rotation;

  assign rotation = phase_q + RotW'(position_q);

  // The window never overshoots, and the flags are exactly the allowed set. The
  // first group of assertions ties the design's window, counts and rotation to
  // the reference, which makes the other properties inductive.
  always_comb begin
    if (rst_n) begin
      if (valid_q) begin
        assert (length_q != '0 && length_q <= CapWindowW'(WindowMax));
        assert (position_q < length_q);
        assert (u_bw_cap.window_left_q == length_q - 1'b1 - position_q);
        assert (u_bw_cap.phase_q == phase_q);
        assert (u_bw_cap.rotation_q == rotation);
        for (int p = 0; p < NumPorts; p++) begin
          assert (granted_q[p] <= GrantedW'(NumSc) * GrantedW'(position_q));
          assert (GrantedW'(u_bw_cap.used_q[p]) == granted_q[p]);
        end
      end else begin
        assert (u_bw_cap.window_left_q == '0);
        assert (u_bw_cap.phase_q == '1);
        assert (u_bw_cap.rotation_q == '1);
        assert (u_bw_cap.used_q == '0);
        assert (capped == '0);
      end
      for (int p = 0; p < NumPorts; p++) begin
        int left;
        int turns;
        left  = int'(lines_q[p]) - int'(granted_q[p]);
        turns = 0;
        for (int s = 0; s < NumSc; s++) turns += int'(turn_q[s][p]);
        if (valid_q && lines_q[p] != '0 && cap_lines[p] == lines_q[p]) begin
          assert (granted_q[p] + GrantedW'(granted_now[p]) <= GrantedW'(lines_q[p]));
        end
        for (int s = 0; s < NumSc; s++) begin
          int   distance;
          int   nearer;
          logic allowed;
          distance = int'(RotW'(RotW'(s) - rotation));
          nearer   = 0;
          for (int t = 0; t < NumSc; t++) begin
            if (turn_q[t][p] && int'(RotW'(RotW'(t) - rotation)) < distance) nearer++;
          end
          if (left >= int'(NumSc)) allowed = 1'b1;
          else if (left <= 0) allowed = 1'b0;
          else if (turn_q[s][p]) allowed = nearer < left;
          else allowed = distance < left - turns;
          if (valid_q && lines_q[p] != '0) assert (capped[s][p] == !allowed);
          if (cap_off_q[p]) assert (!capped[s][p]);
        end
      end
    end
  end

endmodule
