// Per-port bandwidth caps over every subchannel. Each port's grants from all
// arbiters are counted in back-to-back windows of cap_window cycles, and a port
// that has had its cap_lines is held off every arbiter until the window ends.
// When fewer lines are left than there are arbiters, only as many arbiters as
// lines may grant the port, taken in an order that rotates every cycle and
// starts each window one arbiter further on. Arbiters whose aging turn belongs
// to the port take those last lines first, so a turn is never passed by the
// port's own lines on other subchannels.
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

    // Grants of every arbiter, and the ports that hold each arbiter's turn
    input logic [NumSc-1:0][NumPorts-1:0] arb_cap_rd_grant,
    input logic [NumSc-1:0][NumPorts-1:0] arb_cap_wr_grant,
    input logic [NumSc-1:0][NumPorts-1:0] arb_cap_turn,

    // Ports each arbiter must not grant in the next cycle
    output logic [NumSc-1:0][NumPorts-1:0] cap_arb_capped
);

  localparam int unsigned UsedW = CapLinesW + 1;
  localparam int unsigned RotW = $clog2(NumSc);
  localparam int unsigned LeftW = CapLinesW + 2;
  localparam int unsigned TurnsW = $clog2(NumSc + 1);

  // The rotation wraps by its width, so it needs a power of two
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
  // Cycle j of window k has position (k + j) mod NumSc. The phase is the
  // window's k and starts from all ones, so that the first window is 0.
  // Arbiter s lies at distance (s - position) mod NumSc.
  logic [RotW-1:0] phase_q;
  logic [RotW-1:0] rotation_q;
  logic [RotW-1:0] phase_next;
  logic [RotW-1:0] rotation_next;

  assign phase_next    = window_end ? phase_q + 1'b1 : phase_q;
  assign rotation_next = window_end ? phase_q + 1'b1 : rotation_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q    <= '1;
      rotation_q <= '1;
    end else if (!window_on) begin
      phase_q    <= '1;
      rotation_q <= '1;
    end else begin
      phase_q    <= phase_next;
      rotation_q <= rotation_next;
    end
  end

  // Lines per port in the current window, and the flags of the next cycle
  // The turns of this cycle decide the flags of the next. An arbiter holding
  // the port's turn may take one of the last L lines when fewer than L other
  // turns of the port lie nearer the rotation position, and any other arbiter
  // only at a distance below L less the turns.
  logic [NumPorts-1:0][CapLinesW-1:0] used_q;
  logic [NumPorts-1:0][CapLinesW-1:0] used_d;
  logic [   NumSc-1:0][ NumPorts-1:0] capped_d;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [UsedW-1:0] sum;
      logic [TurnsW-1:0] turns;
      logic signed [LeftW-1:0] left;
      logic signed [LeftW-1:0] left_free;
      logic cap_on;
      logic all_on;

      sum   = {1'b0, used_q[p]};
      turns = '0;
      for (int s = 0; s < NumSc; s++) begin
        sum   = sum + UsedW'(arb_cap_rd_grant[s][p] || arb_cap_wr_grant[s][p]);
        turns = turns + TurnsW'(arb_cap_turn[s][p]);
      end
      if (!window_on || window_end) used_d[p] = '0;
      else if (sum[UsedW-1]) used_d[p] = '1;
      else used_d[p] = sum[CapLinesW-1:0];

      cap_on    = window_on && (cfg.cap_lines[p] != '0);
      left      = LeftW'(cfg.cap_lines[p]) - LeftW'(used_d[p]);
      left_free = left - LeftW'(turns);
      all_on    = (left >= $signed(LeftW'(NumSc)));
      for (int s = 0; s < NumSc; s++) begin
        logic [RotW-1:0] distance;
        logic [TurnsW-1:0] nearer;
        logic allowed;
        distance = RotW'(s) - rotation_next;
        nearer   = '0;
        for (int t = 0; t < NumSc; t++) begin
          logic [RotW-1:0] other;
          other  = RotW'(t) - rotation_next;
          nearer = nearer + TurnsW'(arb_cap_turn[t][p] && (other < distance));
        end
        if (arb_cap_turn[s][p]) allowed = left > $signed(LeftW'(nearer));
        else allowed = all_on || (left_free > $signed(LeftW'(distance)));
        capped_d[s][p] = cap_on && !allowed;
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

endmodule
