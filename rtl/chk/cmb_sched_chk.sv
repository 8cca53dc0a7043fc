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
    input cmb_cfg_t                                    cfg,
    input logic                                        init_sched_hold,
    input cmb_ref_req_t                                ref_sched_req,
    input logic             [MergeBufs-1:0]            mbuf_busy_q,
    input logic                                        read_protect_q,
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
    input logic             [QueueIdxW-1:0]            wq_ins_idx,
    input cmb_line_req_t                               ins_req,
    input logic             [ NumBanks-1:0]            bank_open,
    input logic             [ NumBanks-1:0]            page_timeout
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

  // Lines as inserted, because the read queue keeps no column
  cmb_line_req_t [Depth-1:0] rq_line_q;
  cmb_line_req_t [Depth-1:0] wq_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_line_q <= '0;
      wq_line_q <= '0;
    end else begin
      if (rq_ins_valid) rq_line_q[rq_ins_idx[DepthW-1:0]] <= ins_req;
      if (wq_ins_valid) wq_line_q[wq_ins_idx[DepthW-1:0]] <= ins_req;
    end
  end

  // No RD into a full tag FIFO
  a_tag_full :
  assert property (@(posedge clk) disable iff (!rst_n) rd_placed |-> !dp_sched_tag_full);

  // A placed CAS belongs to exactly the queued entry it was picked for
  a_cas_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_placed |-> cas_entry.valid && !cas_entry.dep_valid && cas_entry.row_hit &&
                     (cas_wr_q == (pack_issue_s3[PICK_CAS].cmd == CMD_WR)) &&
                     cas_entry.bg == pack_issue_s3[PICK_CAS].bg &&
                     cas_entry.ba == pack_issue_s3[PICK_CAS].ba);
  a_cas_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_placed |-> pack_issue_s3[PICK_CAS].row[10:4] ==
                     (cas_wr_q ? wq_line_q[cas_idx_q[DepthW-1:0]].col :
                                 rq_line_q[cas_idx_q[DepthW-1:0]].col));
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
      wr_placed && cas_entry.partial |-> cas_entry.mbuf_valid && dp_sched_mbuf_ready[cas_entry.mbuf]);
  a_merge_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dp_rd_tag.valid && sched_dp_rd_tag.dest == DEST_MERGE |-> $past(
      merge_rd_placed
  ));

  // Picks of one cycle fall in different banks, and a refresh or RFM shares
  // no bank with them
  logic maint_is_ref;
  logic [NumBanks-1:0] maint_banks;

  always_comb begin
    cmb_slot_t maint;
    maint = sched_pack_pick_s3[PICK_MAINT];
    maint_is_ref = maint.valid && !init_sched_hold &&
                   maint.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB};
    for (int b = 0; b < NumBanks; b++) begin
      maint_banks[b] = maint.cmd inside {CMD_REFAB, CMD_RFMAB} || BaW'(b) == maint.ba;
    end
  end

  for (genvar i = 0; i < int'(PICK_MAINT); i++) begin : g_pick
    for (genvar j = i + 1; j < int'(PICK_MAINT); j++) begin : g_other
      a_bank_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_pack_pick_s3[i].valid && sched_pack_pick_s3[j].valid |->
          {sched_pack_pick_s3[i].bg, sched_pack_pick_s3[i].ba} !=
          {sched_pack_pick_s3[j].bg, sched_pack_pick_s3[j].ba});
    end
    a_maint_disjoint :
    assert property (@(posedge clk) disable iff (!rst_n)
        maint_is_ref && sched_pack_pick_s3[i].valid |->
        !maint_banks[{
      sched_pack_pick_s3[i].bg, sched_pack_pick_s3[i].ba
    }]);
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_sched_hold |-> !sched_pack_pick_s3[i].valid);
  end

  // No ACT to a bank whose activates are blocked
  a_act_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_issue_s3[PICK_ACT].valid |->
      !ref_sched_req.act_block[{
    pack_issue_s3[PICK_ACT].bg, pack_issue_s3[PICK_ACT].ba
  }]);

  // At most one pick carries an ACT, placed or not, so the queues take its row
  // by command
  logic [NumPicks-1:0] act_cmd;

  always_comb begin
    for (int p = 0; p < NumPicks; p++) act_cmd[p] = pack_issue_s3[p].cmd == CMD_ACT;
  end

  a_one_act :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(act_cmd));

  // A placed CAS releases its entry in the same cycle, so it is served once
  a_cas_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_placed |-> (cas_wr_q ? wq_done[cas_idx_q[DepthW-1:0]] : rq_free[cas_idx_q[DepthW-1:0]]));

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
            wq_entry[a].bg == wq_entry[b].bg && wq_entry[a].ba == wq_entry[b].ba &&
            wq_entry[a].row == wq_entry[b].row && wq_entry[a].col == wq_entry[b].col) begin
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
        if (!same_line(rq_line_q[e], wq_line_q[rdep])) rd_dep_ok = 1'b0;
      end
      if (wq_valid[e] && wq_entry[e].dep_valid) begin
        if (!wq_valid[wdep] || !wr_before_wr_q[e][wdep]) wr_dep_ok = 1'b0;
        if (!same_line(wq_line_q[e], wq_line_q[wdep])) wr_dep_ok = 1'b0;
      end
    end
  end

  a_rd_dep_older_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_dep_ok);
  a_wr_dep_older_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_dep_ok);

  // Batching. A read is ready when it waits for no write and, for a merge read,
  // a merge buffer is free. We count the commands of each run from the slots.
  logic            rd_ready_now;
  logic            rd_ready_q;
  logic [CapW+1:0] wr_run_q;
  logic [CapW+1:0] rd_protected_q;
  logic            protect_live_q;
  logic            protect_prev_q;
  logic            wr_picked;

  always_comb begin
    rd_ready_now = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      rd_ready_now |= rq_entry[e].valid && !rq_entry[e].dep_valid &&
                      (!rq_entry[e].merge || !(&mbuf_busy_q));
    end
  end

  assign wr_picked = sched_pack_pick_s3[PICK_CAS].valid && sched_pack_pick_s3[PICK_CAS].cmd == CMD_WR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ready_q     <= 1'b0;
      wr_run_q       <= '0;
      rd_protected_q <= '0;
      protect_live_q <= 1'b0;
      protect_prev_q <= 1'b0;
    end else begin
      rd_ready_q     <= rd_ready_now;
      protect_prev_q <= read_protect_q;

      // WRs placed in a row while reads stayed ready
      if (rd_placed || !rd_ready_q) wr_run_q <= '0;
      else if (wr_placed && wr_run_q != '1) wr_run_q <= wr_run_q + 1'b1;

      // RDs placed since a write batch ended at its cap. The protection flag
      // stays set through the whole read batch, so only its rise opens a window.
      if (read_protect_q && !protect_prev_q) begin
        protect_live_q <= 1'b1;
        rd_protected_q <= '0;
      end else if (protect_live_q && (wr_picked || !rd_ready_q)) begin
        protect_live_q <= 1'b0;
      end else if (rd_placed && rd_protected_q != '1) begin
        rd_protected_q <= rd_protected_q + 1'b1;
      end
    end
  end

  // While reads are ready a write batch ends at its cap, with two WRs already
  // picked when the turn is taken
  a_write_batch_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.starve_cap != '0 |-> wr_run_q <= (CapW + 2)'(cfg.starve_cap) + 2);

  // After that, reads run to their own cap or until none is ready
  a_read_batch_after_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      protect_live_q && wr_picked && rd_ready_q |->
      rd_protected_q >= (CapW + 2)'(cfg.starve_cap));

  // Page timeout. We count the cycles since the bank's last ACT, RD or WR from
  // any pick, and in a second count also since any queued hit to it, both
  // restarted while the bank is closed or PAGE_TIMEOUT has changed in the last
  // three cycles. The timer's PRE is two cycles behind its timeout, so a timeout
  // must not come before 7/8 of the value less two, and must have come at the
  // value less two.
  localparam int unsigned SinceW = PageTimeoutW + 1;

  logic [PageTimeoutW-1:0] page_value_q [       3];
  logic                    page_stable;
  logic [      SinceW-1:0] page_acting;
  logic [      SinceW-1:0] page_least;
  logic [    NumBanks-1:0] page_cmd;
  logic [    NumBanks-1:0] page_hit;
  logic [      SinceW-1:0] since_cmd_q  [NumBanks];
  logic [      SinceW-1:0] since_quiet_q[NumBanks];

  assign page_stable = cfg.page_timeout == page_value_q[0] &&
                       page_value_q[0] == page_value_q[1] && page_value_q[1] == page_value_q[2];
  assign page_acting = cfg.page_timeout < 8 ? SinceW'(8) : SinceW'(cfg.page_timeout);
  assign page_least = page_acting - (page_acting >> 3);

  always_comb begin
    page_cmd = '0;
    page_hit = '0;
    for (int p = 0; p < NumPicks; p++) begin
      if (pack_issue_s3[p].valid && pack_issue_s3[p].cmd inside {CMD_ACT, CMD_RD, CMD_WR}) begin
        page_cmd[{pack_issue_s3[p].bg, pack_issue_s3[p].ba}] = 1'b1;
      end
    end
    for (int e = 0; e < Depth; e++) begin
      if (rq_entry[e].valid && rq_entry[e].row_hit)
        page_hit[{rq_entry[e].bg, rq_entry[e].ba}] = 1'b1;
      if (wq_entry[e].valid && wq_entry[e].row_hit)
        page_hit[{wq_entry[e].bg, wq_entry[e].ba}] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_value_q <= '{default: '0};
      for (int b = 0; b < NumBanks; b++) begin
        since_cmd_q[b]   <= '0;
        since_quiet_q[b] <= '0;
      end
    end else begin
      page_value_q <= '{cfg.page_timeout, page_value_q[0], page_value_q[1]};
      for (int b = 0; b < NumBanks; b++) begin
        if (!page_stable || !bank_open[b] || page_cmd[b]) since_cmd_q[b] <= SinceW'(1);
        else if (since_cmd_q[b] != '1) since_cmd_q[b] <= since_cmd_q[b] + 1'b1;
        if (!page_stable || !bank_open[b] || page_cmd[b] || page_hit[b]) begin
          since_quiet_q[b] <= SinceW'(1);
        end else if (since_quiet_q[b] != '1) begin
          since_quiet_q[b] <= since_quiet_q[b] + 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_page
    a_page_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg.page_timeout != '0 && page_stable && bank_open[b] && page_timeout[b] |->
        since_cmd_q[b] >= page_least - 2);
    a_page_not_late :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg.page_timeout != '0 && page_stable && bank_open[b] &&
        since_quiet_q[b] >= page_acting - 2 |-> page_timeout[b]);
  end

endmodule

bind cmb_sched cmb_sched_chk #(
    .Depth(QueueDepth)
) u_sched_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg                (cfg),
    .init_sched_hold    (init_sched_hold),
    .ref_sched_req      (ref_sched_req),
    .mbuf_busy_q        (mbuf_busy_q),
    .read_protect_q     (read_protect_q),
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
    .wq_ins_idx         (wq_ins_idx),
    .ins_req            (arb_sched_ins_req_s2),
    .bank_open          (timing_sched_ready.open),
    .page_timeout       (u_elig.timeout)
);
