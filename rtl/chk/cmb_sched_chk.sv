// Assertions of the subchannel scheduler

// The checker reads a few fields of wide structs and uses the reset as a disable.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module cmb_sched_chk
  import cmb_pkg::*;
#(
    parameter int unsigned Depth = 32
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        init_sched_hold,
    input logic                                        sched_init_cmd_done,
    input cmb_slot_t        [ NumPicks-1:0]            sched_pack_pick_s3,
    input cmb_issue_t       [ NumPicks-1:0]            pack_issue_s3,
    input logic                                        dp_sched_tag_full,
    input cmb_rd_tag_t                                 sched_dp_rd_tag,
    input logic                                        cas_wr_q,
    input logic             [QueueIdxW-1:0]            cas_idx_q,
    input logic                                        merge_rd_placed,
    input logic                                        mbuf_alloc_valid,
    input logic             [MergeBufs-1:0]            dp_sched_mbuf_ready,
    input cmb_queue_entry_t [    Depth-1:0]            rq_entry,
    input cmb_queue_entry_t [    Depth-1:0]            wq_entry,
    input logic             [    Depth-1:0][Depth-1:0] wq_older,
    input logic             [    Depth-1:0]            rq_free,
    input logic             [    Depth-1:0]            wq_done,
    input logic                                        rq_ins_valid,
    input logic                                        wq_ins_valid,
    input logic             [QueueIdxW-1:0]            rq_ins_idx,
    input logic             [QueueIdxW-1:0]            wq_ins_idx
);

  localparam int unsigned DepthW = $clog2(Depth);

  logic cas_placed;
  logic rd_placed;
  logic wr_placed;
  cmb_queue_entry_t cas_entry;

  assign cas_placed = pack_issue_s3[PICK_CAS].valid;
  assign rd_placed  = cas_placed && pack_issue_s3[PICK_CAS].cmd == CMD_RD;
  assign wr_placed  = cas_placed && pack_issue_s3[PICK_CAS].cmd == CMD_WR;
  assign cas_entry  = cas_wr_q ? wq_entry[cas_idx_q[DepthW-1:0]] : rq_entry[cas_idx_q[DepthW-1:0]];

  // No RD into a full tag FIFO
  a_tag_full :
  assert property (@(posedge clk) disable iff (!rst_n) rd_placed |-> !dp_sched_tag_full);

  // A placed CAS belongs to exactly the queued entry it was picked for
  a_cas_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_placed |-> cas_entry.valid && !cas_entry.dep_valid && cas_entry.row_hit &&
                     (cas_wr_q == (pack_issue_s3[PICK_CAS].cmd == CMD_WR)) &&
                     cas_entry.req.bg == pack_issue_s3[PICK_CAS].bg &&
                     cas_entry.req.ba == pack_issue_s3[PICK_CAS].ba);
  a_cas_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_placed |=> !(pack_issue_s3[PICK_CAS].valid && $stable(
      cas_idx_q
  ) && $stable(
      cas_wr_q
  )));

  // Merge buffers
  a_merge_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) merge_rd_placed |-> mbuf_alloc_valid);
  a_merge_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_placed && cas_entry.req.partial |-> cas_entry.mbuf_valid && dp_sched_mbuf_ready[cas_entry.mbuf]);
  a_merge_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dp_rd_tag.valid && sched_dp_rd_tag.dest == DEST_MERGE |-> $past(
      merge_rd_placed
  ));

  // Picks of one cycle fall in different banks, and a refresh goes alone
  for (genvar i = 0; i < int'(PICK_MAINT); i++) begin : g_pick
    for (genvar j = i + 1; j < int'(PICK_MAINT); j++) begin : g_other
      a_bank_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_pack_pick_s3[i].valid && sched_pack_pick_s3[j].valid |->
          {sched_pack_pick_s3[i].bg, sched_pack_pick_s3[i].ba} !=
          {sched_pack_pick_s3[j].bg, sched_pack_pick_s3[j].ba});
    end
    a_ref_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_pack_pick_s3[PICK_MAINT].valid && sched_pack_pick_s3[PICK_MAINT].cmd == CMD_REFAB &&
        !init_sched_hold |-> !sched_pack_pick_s3[i].valid);
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_sched_hold |-> !sched_pack_pick_s3[i].valid);
  end

  a_done_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_init_cmd_done |-> init_sched_hold && pack_issue_s3[PICK_MAINT].valid);

  // Dependencies point only at older queued writes
  for (genvar e = 0; e < Depth; e++) begin : g_dep
    a_wr_dep :
    assert property (@(posedge clk) disable iff (!rst_n)
        wq_entry[e].valid && wq_entry[e].dep_valid |->
        wq_entry[wq_entry[e].dep_idx[DepthW-1:0]].valid && wq_older[wq_entry[e].dep_idx[DepthW-1:0]][e]);
    a_rd_dep :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_entry[e].valid && rq_entry[e].dep_valid |->
        wq_entry[rq_entry[e].dep_idx[DepthW-1:0]].valid);
  end

  // At most one latest write per line
  logic latest_unique;

  always_comb begin
    latest_unique = 1'b1;
    for (int a = 0; a < Depth; a++) begin
      for (int b = a + 1; b < Depth; b++) begin
        if (wq_entry[a].valid && wq_entry[a].latest && wq_entry[b].valid && wq_entry[b].latest &&
            wq_entry[a].req.bg == wq_entry[b].req.bg && wq_entry[a].req.ba == wq_entry[b].req.ba &&
            wq_entry[a].req.row == wq_entry[b].req.row && wq_entry[a].req.col == wq_entry[b].req.col) begin
          latest_unique = 1'b0;
        end
      end
    end
  end

  a_latest_unique :
  assert property (@(posedge clk) disable iff (!rst_n) latest_unique);

  // Releases hit held entries only
  logic [Depth-1:0] rq_valid;
  logic [Depth-1:0] wq_valid;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      rq_valid[e] = rq_entry[e].valid;
      wq_valid[e] = wq_entry[e].valid;
    end
  end

  a_rd_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_free & ~rq_valid) == '0);
  a_wr_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (wq_done & ~wq_valid) == '0);

  // Reference insertion order: write w was queued before entry e was inserted
  logic [Depth-1:0][Depth-1:0] wr_before_rd_q;
  logic [Depth-1:0][Depth-1:0] wr_before_wr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_before_rd_q <= '0;
      wr_before_wr_q <= '0;
    end else begin
      for (int e = 0; e < Depth; e++) begin
        for (int w = 0; w < Depth; w++) begin
          if (wq_done[w]) begin
            wr_before_rd_q[e][w] <= 1'b0;
            wr_before_wr_q[e][w] <= 1'b0;
          end
        end
      end
      if (rq_ins_valid) begin
        for (int w = 0; w < Depth; w++) begin
          wr_before_rd_q[rq_ins_idx[DepthW-1:0]][w] <= wq_valid[w] && !wq_done[w];
        end
      end
      if (wq_ins_valid) begin
        for (int w = 0; w < Depth; w++) begin
          wr_before_wr_q[wq_ins_idx[DepthW-1:0]][w] <= wq_valid[w] && !wq_done[w];
        end
      end
    end
  end

  // A dependency names an older queued write to the same line
  logic rd_dep_ok;
  logic wr_dep_ok;

  function automatic logic same_line(cmb_line_req_t a, cmb_line_req_t b);
    return a.bg == b.bg && a.ba == b.ba && a.row == b.row && a.col == b.col;
  endfunction

  always_comb begin
    rd_dep_ok = 1'b1;
    wr_dep_ok = 1'b1;
    for (int e = 0; e < Depth; e++) begin
      logic [DepthW-1:0] rdep;
      logic [DepthW-1:0] wdep;
      rdep = rq_entry[e].dep_idx[DepthW-1:0];
      wdep = wq_entry[e].dep_idx[DepthW-1:0];
      if (rq_valid[e] && rq_entry[e].dep_valid) begin
        if (!wq_valid[rdep] || !wr_before_rd_q[e][rdep]) rd_dep_ok = 1'b0;
        if (!same_line(rq_entry[e].req, wq_entry[rdep].req)) rd_dep_ok = 1'b0;
      end
      if (wq_valid[e] && wq_entry[e].dep_valid) begin
        if (!wq_valid[wdep] || !wr_before_wr_q[e][wdep]) wr_dep_ok = 1'b0;
        if (!same_line(wq_entry[e].req, wq_entry[wdep].req)) wr_dep_ok = 1'b0;
      end
    end
  end

  a_rd_dep_older_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_dep_ok);
  a_wr_dep_older_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_dep_ok);

endmodule

bind cmb_sched cmb_sched_chk #(
    .Depth(QueueDepth)
) u_sched_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_sched_hold    (init_sched_hold),
    .sched_init_cmd_done(sched_init_cmd_done),
    .sched_pack_pick_s3 (sched_pack_pick_s3),
    .pack_issue_s3      (pack_issue_s3),
    .dp_sched_tag_full  (dp_sched_tag_full),
    .sched_dp_rd_tag    (sched_dp_rd_tag),
    .cas_wr_q           (cas_wr_q),
    .cas_idx_q          (cas_idx_q),
    .merge_rd_placed    (merge_rd_placed),
    .mbuf_alloc_valid   (mbuf_alloc_valid),
    .dp_sched_mbuf_ready(dp_sched_mbuf_ready),
    .rq_entry           (rq_entry),
    .wq_entry           (wq_entry),
    .wq_older           (u_wr_queue.older),
    .rq_free            (rq_free),
    .wq_done            (wq_done),
    .rq_ins_valid       (rq_ins_valid),
    .wq_ins_valid       (wq_ins_valid),
    .rq_ins_idx         (rq_ins_idx),
    .wq_ins_idx         (wq_ins_idx)
);
