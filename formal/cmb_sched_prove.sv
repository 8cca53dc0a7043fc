// Formal harness of the scheduler queues at a small depth, with free packer decisions
module cmb_sched_prove
  import cmb_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk,

    input logic                                          ins_valid,
    input logic                                          ins_write,
    input logic                                          ins_partial,
    input logic                                          ins_bg,
    input logic                                          ins_row,
    input logic                                          ins_col,
    input logic            [    PortW-1:0]               ins_port,
    input logic            [ NumPicks-1:0]               place,
    input logic            [ NumPicks-1:0][SlotIdxW-1:0] place_slot,
    input cmb_bank_ready_t                               timing_ready,
    input logic                                          open_row_bit,
    input cmb_ref_req_t                                  ref_req,
    input logic                                          init_hold,
    input cmb_slot_t                                     init_cmd,
    input logic                                          tag_full,
    input logic            [MergeBufs-1:0]               mbuf_ready,
    input logic            [MergeBufs-1:0]               mbuf_release,
    input logic                                          cycle_parity
);

  localparam int unsigned IdxW = $clog2(Depth);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Configuration held constant
  cmb_cfg_t cfg;

  always_comb begin
    cfg                = '0;
    cfg.wr_dly         = DelayW'(3);
    cfg.wq_high        = (QueueIdxW + 1)'(3);
    cfg.wq_low         = (QueueIdxW + 1)'(1);
    cfg.starve_cap     = CapW'(2);
    cfg.hit_cap        = CapW'(1);
    cfg.traffic_enable = 1'b1;
  end

  // Two bank groups, one bank each, two rows and two columns so lines collide
  cmb_line_req_t ins_req;

  always_comb begin
    ins_req         = '0;
    ins_req.port    = ins_port;
    ins_req.write   = ins_write;
    ins_req.partial = ins_write && ins_partial;
    ins_req.bg      = BgW'(ins_bg);
    ins_req.row     = RowW'(ins_row);
    ins_req.col     = ColLineW'(ins_col);
  end

  cmb_slot_t     [NumPicks-1:0] pick;
  cmb_issue_t    [NumPicks-1:0] issue;
  logic          [ QueueIdxW:0] rd_free;
  logic          [ QueueIdxW:0] wr_free;
  logic                         init_done;
  cmb_rd_tag_t                  rd_tag;
  cmb_wr_issue_t                wr_issue;
  logic                         idle;

  // The packer places any subset of the picks
  always_comb begin
    for (int p = 0; p < NumPicks; p++) begin
      issue[p].valid = pick[p].valid && place[p];
      issue[p].cmd   = pick[p].cmd;
      issue[p].bg    = pick[p].bg;
      issue[p].ba    = pick[p].ba;
      issue[p].row   = pick[p].addr;
      issue[p].ap    = pick[p].ap;
      issue[p].slot  = place_slot[p];
    end
  end

  cmb_sched #(
      .NumPorts  (4),
      .QueueDepth(Depth),
      .ScIndex   (0)
  ) u_sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .cycle_parity            (cycle_parity),
      .arb_sched_ins_req_s2    (ins_req),
      .arb_sched_ins_valid_s2  (ins_valid),
      .sched_arb_rd_free       (rd_free),
      .sched_arb_wr_free       (wr_free),
      .timing_sched_ready      (timing_ready),
      .timing_sched_ins_row    (RowW'(open_row_bit)),
      .ref_sched_req           (ref_req),
      .init_sched_hold         (init_hold),
      .init_sched_cmd          (init_cmd),
      .sched_init_cmd_done     (init_done),
      .sched_pack_pick_s3      (pick),
      .pack_issue_s3           (issue),
      .sched_dp_rd_tag         (rd_tag),
      .sched_dp_wr_issue       (wr_issue),
      .dp_sched_tag_full       (tag_full),
      .dp_sched_mbuf_ready     (mbuf_ready),
      .dp_sched_mbuf_release   (mbuf_release),
      .dp_sched_scrub_drop     (1'b0),
      .dp_sched_scrub_drop_mbuf(1'b0),
      .sched_idle              (idle)
  );

  // Arbiter contract: a grant needs room in its queues
  logic rq_ins;
  logic wq_ins;

  assign rq_ins = ins_valid && (!ins_write || ins_partial);
  assign wq_ins = ins_valid && ins_write;

  always_comb begin
    if (rst_n) begin
      assume (!rq_ins || u_sched.rq_count < (QueueIdxW + 1)'(Depth));
      assume (!wq_ins || u_sched.wq_count < (QueueIdxW + 1)'(Depth));
    end
  end

  cmb_queue_entry_t [Depth-1:0] rq_entry;
  cmb_queue_entry_t [Depth-1:0] wq_entry;
  logic             [Depth-1:0] rq_valid;
  logic             [Depth-1:0] wq_valid;
  logic             [Depth-1:0] rq_release;
  logic             [Depth-1:0] wq_release;
  logic             [ IdxW-1:0] rq_slot;
  logic             [ IdxW-1:0] wq_slot;

  assign rq_entry   = u_sched.rq_entry;
  assign wq_entry   = u_sched.wq_entry;
  assign rq_valid   = u_sched.rq_valid;
  assign wq_valid   = u_sched.wq_valid;
  assign rq_release = u_sched.rq_free;
  assign wq_release = u_sched.wq_done;
  assign rq_slot    = u_sched.rq_ins_idx[IdxW-1:0];
  assign wq_slot    = u_sched.wq_ins_idx[IdxW-1:0];

  // Reference insertion order: write w was queued before entry e was inserted
  logic [Depth-1:0][Depth-1:0] ref_wr_before_rd_q;
  logic [Depth-1:0][Depth-1:0] ref_wr_before_wr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_wr_before_rd_q <= '0;
      ref_wr_before_wr_q <= '0;
    end else begin
      for (int e = 0; e < Depth; e++) begin
        for (int w = 0; w < Depth; w++) begin
          if (wq_release[w]) begin
            ref_wr_before_rd_q[e][w] <= 1'b0;
            ref_wr_before_wr_q[e][w] <= 1'b0;
          end
        end
      end
      if (rq_ins) begin
        for (int w = 0; w < Depth; w++)
        ref_wr_before_rd_q[rq_slot][w] <= wq_valid[w] && !wq_release[w];
      end
      if (wq_ins) begin
        for (int w = 0; w < Depth; w++)
        ref_wr_before_wr_q[wq_slot][w] <= wq_valid[w] && !wq_release[w];
      end
    end
  end

  // Lines as inserted, because the read queue keeps no column
  cmb_line_req_t [Depth-1:0] rq_line_q;
  cmb_line_req_t [Depth-1:0] wq_line_q;

  always_ff @(posedge clk) begin
    if (rq_ins) rq_line_q[rq_slot] <= ins_req;
    if (wq_ins) wq_line_q[wq_slot] <= ins_req;
  end

  // Dependencies and releases
  logic rd_dep_ok;
  logic wr_dep_ok;

  function automatic logic same_line(cmb_line_req_t a, cmb_line_req_t b);
    return a.bg == b.bg && a.ba == b.ba && a.row == b.row && a.col == b.col;
  endfunction

  always_comb begin
    rd_dep_ok = 1'b1;
    wr_dep_ok = 1'b1;
    for (int e = 0; e < Depth; e++) begin
      logic [IdxW-1:0] rdep;
      logic [IdxW-1:0] wdep;
      rdep = rq_entry[e].dep_idx[IdxW-1:0];
      wdep = wq_entry[e].dep_idx[IdxW-1:0];
      if (rq_valid[e] && rq_entry[e].dep_valid) begin
        if (!wq_valid[rdep] || !ref_wr_before_rd_q[e][rdep]) rd_dep_ok = 1'b0;
        if (!same_line(rq_line_q[e], wq_line_q[rdep])) rd_dep_ok = 1'b0;
      end
      if (wq_valid[e] && wq_entry[e].dep_valid) begin
        if (!wq_valid[wdep] || !ref_wr_before_wr_q[e][wdep]) wr_dep_ok = 1'b0;
        if (!same_line(wq_line_q[e], wq_line_q[wdep])) wr_dep_ok = 1'b0;
      end
    end
  end

  // At most one pick carries an ACT, so the queues take the row by command
  logic [NumPicks-1:0] act_cmd;

  always_comb begin
    for (int p = 0; p < NumPicks; p++) act_cmd[p] = pick[p].cmd == CMD_ACT;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_one_act : assert ((act_cmd & (act_cmd - 1'b1)) == '0);
      a_rd_dep_older_write : assert (rd_dep_ok);
      a_wr_dep_older_write : assert (wr_dep_ok);
      a_rd_release_held : assert ((rq_release & ~rq_valid) == '0);
      a_wr_release_held : assert ((wq_release & ~wq_valid) == '0);
    end
  end

endmodule
