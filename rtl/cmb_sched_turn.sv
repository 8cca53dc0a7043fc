// Read and write batching of one subchannel. The scheduler serves one direction
// at a time and turns on the write watermarks, when its direction has nothing
// ready, or when the batch has run the starvation cap while the other side
// waits. A read batch that follows a write batch ended by its cap is protected
// from the high watermark, so a steady write stream cannot hold reads to one
// CAS per turn.
module cmb_sched_turn
  import cmb_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,

    input logic [QueueIdxW:0] wq_count,
    input logic               rd_avail_s2,
    input logic               wr_avail_s2,
    input logic               cas_placed,
    input logic               cas_placed_wr,

    output logic turn_dir_wr_q,
    output logic turn_read_protect_q
);

  logic            hold_q;
  logic [CapW-1:0] starve_q;
  logic            cur_avail;
  logic            other_avail;
  logic            starved;
  logic            low_mark;
  logic            high_mark;
  logic            dir_cas_placed;
  logic            turn;

  assign cur_avail      = turn_dir_wr_q ? wr_avail_s2 : rd_avail_s2;
  assign other_avail    = turn_dir_wr_q ? rd_avail_s2 : wr_avail_s2;
  assign starved        = cfg.starve_cap != '0 && starve_q >= cfg.starve_cap;
  assign low_mark       = wq_count <= cfg.wq_low;
  assign high_mark      = wq_count >= cfg.wq_high;
  assign dir_cas_placed = cas_placed && cas_placed_wr == turn_dir_wr_q;

  // After a turn the new direction is kept until it has placed a CAS, because
  // right after a write burst no read meets tWTR for several cycles.
  always_comb begin
    turn = 1'b0;
    if (!hold_q && other_avail) begin
      if (turn_dir_wr_q) turn = low_mark || !cur_avail || starved;
      else turn = (high_mark && !turn_read_protect_q) || !cur_avail || starved;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_dir_wr_q       <= 1'b0;
      turn_read_protect_q <= 1'b0;
      hold_q              <= 1'b0;
      starve_q            <= '0;
    end else if (turn) begin
      turn_dir_wr_q       <= !turn_dir_wr_q;
      turn_read_protect_q <= turn_dir_wr_q && starved && cur_avail && !low_mark;
      hold_q              <= 1'b1;
      starve_q            <= '0;
    end else begin
      if (dir_cas_placed || !cur_avail) hold_q <= 1'b0;
      if (dir_cas_placed && other_avail && starve_q != '1) starve_q <= starve_q + 1'b1;
    end
  end

  // Fields read elsewhere
  logic unused;
  assign unused = ^cfg;

endmodule
