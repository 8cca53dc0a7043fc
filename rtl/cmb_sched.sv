// Scheduler of one subchannel: a read and a write queue and three stages from
// eligibility to placement. Stage one registers which entries could take a CAS
// or an ACT, stage two picks first-ready oldest-first over the age matrices (CAS
// in the current direction, preferring a fresh bank group, ACT in either) plus a
// PRE and a maintenance command per bank, and stage three is the packer. The
// packer's report frees entries, clears dependants, moves row-hit bits and
// allocates merge buffers, and we add auto-precharge to the CAS on its way there.
module cmb_sched
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned QueueDepth = 32,
    parameter int unsigned ScIndex = 0
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,
    input logic     cycle_parity,

    // Insertion from the arbiter
    input  cmb_line_req_t               arb_sched_ins_req_s2,
    input  logic                        arb_sched_ins_valid_s2,
    output logic          [QueueIdxW:0] sched_arb_rd_free,
    output logic          [QueueIdxW:0] sched_arb_wr_free,

    // Bank state and timing legality
    input cmb_bank_ready_t timing_sched_ready,
    input cmb_open_row_t   timing_sched_open_row,

    // Refresh and command list
    input  cmb_ref_req_t ref_sched_req,
    input  logic         init_sched_hold,
    input  cmb_slot_t    init_sched_cmd,
    output logic         sched_init_cmd_done,

    // Picks to the packer and what it placed
    output cmb_slot_t  [NumPicks-1:0] sched_pack_pick_s3,
    input  cmb_issue_t [NumPicks-1:0] pack_issue_s3,

    // Data path
    output cmb_rd_tag_t                   sched_dp_rd_tag,
    output cmb_wr_issue_t                 sched_dp_wr_issue,
    input  logic                          dp_sched_tag_full,
    input  logic          [MergeBufs-1:0] dp_sched_mbuf_ready,
    input  logic          [MergeBufs-1:0] dp_sched_mbuf_release,
    input  logic                          dp_sched_scrub_drop,
    input  logic          [MergeBufW-1:0] dp_sched_scrub_drop_mbuf,

    output logic sched_idle
);

  localparam int unsigned Depth = QueueDepth;
  localparam int unsigned DepthW = $clog2(Depth);

  typedef logic [Depth-1:0] entry_vec_t;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  logic                                        rq_ins_valid;
  cmb_queue_entry_t                            rq_ins_entry;
  logic             [QueueIdxW-1:0]            rq_ins_idx;
  entry_vec_t                                  rq_free;
  logic             [          1:0][Depth-1:0] rq_oldest_req;
  logic             [          1:0][Depth-1:0] rq_oldest;
  cmb_queue_entry_t [    Depth-1:0]            rq_entry;
  entry_vec_t                                  rq_valid;
  logic             [  QueueIdxW:0]            rq_count;

  logic                                        wq_ins_valid;
  cmb_queue_entry_t                            wq_ins_entry;
  logic             [QueueIdxW-1:0]            wq_ins_idx;
  entry_vec_t                                  wq_done;
  entry_vec_t                                  wq_latest_clear;
  logic             [          1:0][Depth-1:0] wq_oldest_req;
  logic             [          1:0][Depth-1:0] wq_oldest;
  cmb_queue_entry_t [    Depth-1:0]            wq_entry;
  entry_vec_t                                  wq_valid;
  logic             [  QueueIdxW:0]            wq_count;

  // Bank events from the packer report
  logic                                        issue_act_valid;
  logic             [    BankW-1:0]            issue_act_bank;
  logic             [     RowW-1:0]            issue_act_row;
  logic             [ NumBanks-1:0]            issue_close;

  // Merge buffers
  logic             [MergeBufs-1:0]            mbuf_busy_q;
  logic             [MergeBufs-1:0]            mbuf_busy_d;
  logic             [MergeBufW-1:0]            mbuf_alloc;
  logic                                        mbuf_alloc_valid;
  logic                                        merge_rd_placed;

  // Stage three state (the registered picks)
  cmb_slot_t        [ NumPicks-1:0]            pick_q;
  cmb_slot_t        [ NumPicks-1:0]            pick_d;
  cmb_slot_t        [ NumPicks-1:0]            pick_prev_q;
  logic                                        cas_wr_q;
  logic                                        cas_wr_d;
  logic             [QueueIdxW-1:0]            cas_idx_q;
  logic             [QueueIdxW-1:0]            cas_idx_d;
  logic                                        cas_merge_q;
  logic                                        cas_merge_d;
  logic                                        cas_late_q;
  logic                                        maint_init_q;
  logic                                        maint_init_d;
  logic                                        maint_ref_q;
  logic                                        maint_ref_d;
  logic                                        maint_ref_prev_q;
  logic                                        cas_old_valid_q;
  logic             [      BgW-1:0]            cas_old_bg_q;
  logic                                        cas_placed;
  logic                                        rd_placed;
  logic                                        wr_placed;

  cmb_queue_entry_t                            rq_cas_entry;
  cmb_queue_entry_t                            wq_cas_entry;

  // ---------------------------------------------------------------------------
  // Packer report
  // ---------------------------------------------------------------------------

  assign cas_placed = pack_issue_s3[PICK_CAS].valid;
  assign rd_placed  = cas_placed && !cas_wr_q;
  assign wr_placed  = cas_placed && cas_wr_q;

  always_comb begin
    issue_act_valid = 1'b0;
    issue_act_bank  = '0;
    issue_act_row   = '0;
    issue_close     = '0;
    for (int p = 0; p < NumPicks; p++) begin
      logic [BankW-1:0] bank;
      bank = {pack_issue_s3[p].bg, pack_issue_s3[p].ba};
      if (pack_issue_s3[p].valid) begin
        unique case (pack_issue_s3[p].cmd)
          CMD_ACT: begin
            issue_act_valid = 1'b1;
            issue_act_bank  = bank;
            issue_act_row   = pack_issue_s3[p].row;
          end
          CMD_RD, CMD_WR: begin
            if (pack_issue_s3[p].ap) issue_close[bank] = 1'b1;
          end
          CMD_PRE: issue_close[bank] = 1'b1;
          // Refresh management closes its banks too
          CMD_PREA, CMD_REFAB, CMD_RFMAB, CMD_SRE: issue_close = '1;
          CMD_PRESB, CMD_REFSB, CMD_RFMSB: begin
            for (int g = 0; g < NumBg; g++) issue_close[{g[BgW-1:0], pack_issue_s3[p].ba}] = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // Entry of the CAS in stage three
  always_comb begin
    rq_cas_entry = rq_entry[cas_idx_q[DepthW-1:0]];
    wq_cas_entry = wq_entry[cas_idx_q[DepthW-1:0]];
  end

  // Read entries leave at their RD
  always_comb begin
    rq_free = '0;
    rq_free[cas_idx_q[DepthW-1:0]] = rd_placed;
  end

  // Write entries leave at their WR or when their scrub is dropped
  always_comb begin
    wq_done = '0;
    wq_done[cas_idx_q[DepthW-1:0]] = wr_placed;
    for (int e = 0; e < Depth; e++) begin
      if (dp_sched_scrub_drop && wq_entry[e].valid && wq_entry[e].req.scrub &&
          wq_entry[e].mbuf_valid && wq_entry[e].mbuf == dp_sched_scrub_drop_mbuf) begin
        wq_done[e] = 1'b1;
      end
    end
  end

  // Merge buffer allocation at the merge RD
  assign merge_rd_placed = rd_placed && cas_merge_q;

  always_comb begin
    mbuf_alloc       = '0;
    mbuf_alloc_valid = 1'b0;
    for (int b = MergeBufs - 1; b >= 0; b--) begin
      if (!mbuf_busy_q[b]) begin
        mbuf_alloc       = MergeBufW'(b);
        mbuf_alloc_valid = 1'b1;
      end
    end
    mbuf_busy_d = mbuf_busy_q & ~dp_sched_mbuf_release;
    if (merge_rd_placed) mbuf_busy_d[mbuf_alloc] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mbuf_busy_q <= '0;
    else mbuf_busy_q <= mbuf_busy_d;
  end

  // ---------------------------------------------------------------------------
  // Insertion, hazard compare and row-hit set
  // ---------------------------------------------------------------------------

  cmb_line_req_t                 ins;
  logic                          ins_valid;
  logic                          ins_bank_open;
  logic                          ins_row_hit;
  logic          [    BankW-1:0] ins_bank;
  entry_vec_t                    ins_match;
  logic                          ins_dep_valid;
  logic          [QueueIdxW-1:0] ins_dep_idx;

  assign ins       = arb_sched_ins_req_s2;
  assign ins_valid = arb_sched_ins_valid_s2;
  assign ins_bank  = {ins.bg, ins.ba};

  // A write placed this cycle is skipped, because its broadcast is now
  always_comb begin
    ins_dep_idx = '0;
    for (int e = 0; e < Depth; e++) begin
      ins_match[e] = wq_entry[e].valid && wq_entry[e].latest && !wq_done[e] &&
                     wq_entry[e].req.bg == ins.bg && wq_entry[e].req.ba == ins.ba &&
                     wq_entry[e].req.row == ins.row && wq_entry[e].req.col == ins.col;
      if (ins_match[e]) ins_dep_idx |= QueueIdxW'(e);
    end
    ins_dep_valid = |ins_match;
  end

  // Open row as of the end of this cycle
  always_comb begin
    ins_bank_open = timing_sched_ready.open[ins_bank];
    ins_row_hit   = ins_bank_open && timing_sched_open_row[ins_bank] == ins.row;
    if (issue_close[ins_bank]) ins_row_hit = 1'b0;
    if (issue_act_valid && issue_act_bank == ins_bank) ins_row_hit = issue_act_row == ins.row;
  end

  // A request that arrives while a miss waits on its bank is younger than that
  // miss, so its hits count against the hit cap
  logic                ins_late;
  logic [NumBanks-1:0] miss_wait_q;

  assign ins_late = miss_wait_q[ins_bank];

  assign rq_ins_valid = ins_valid && (!ins.write || ins.partial);
  assign wq_ins_valid = ins_valid && ins.write;

  always_comb begin
    rq_ins_entry           = '0;
    rq_ins_entry.valid     = 1'b1;
    rq_ins_entry.req       = ins;
    rq_ins_entry.row_hit   = ins_row_hit;
    rq_ins_entry.late      = ins_late;
    rq_ins_entry.dep_valid = ins_dep_valid;
    rq_ins_entry.dep_idx   = ins_dep_idx;
    rq_ins_entry.merge     = ins.write;
    rq_ins_entry.partner   = wq_ins_idx;

    wq_ins_entry           = '0;
    wq_ins_entry.valid     = 1'b1;
    wq_ins_entry.req       = ins;
    wq_ins_entry.row_hit   = ins_row_hit;
    wq_ins_entry.late      = ins_late;
    wq_ins_entry.dep_valid = ins_dep_valid;
    wq_ins_entry.dep_idx   = ins_dep_idx;
    wq_ins_entry.latest    = 1'b1;
    wq_ins_entry.partner   = rq_ins_idx;
  end

  assign wq_latest_clear = wq_ins_valid ? ins_match : '0;

  cmb_txn_queue #(
      .Depth (Depth),
      .NumReq(2)
  ) u_rd_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_queue_ins_valid   (rq_ins_valid),
      .sched_queue_ins_entry   (rq_ins_entry),
      .queue_sched_ins_idx     (rq_ins_idx),
      .sched_queue_free        (rq_free),
      .sched_queue_dep_done    (wq_done),
      .sched_queue_latest_clear('0),
      .sched_queue_act_valid   (issue_act_valid),
      .sched_queue_act_bank    (issue_act_bank),
      .sched_queue_act_row     (issue_act_row),
      .sched_queue_close       (issue_close),
      .sched_queue_mbuf_set    (1'b0),
      .sched_queue_mbuf_idx    ('0),
      .sched_queue_mbuf_buf    ('0),
      .sched_queue_oldest_req  (rq_oldest_req),
      .queue_sched_oldest      (rq_oldest),
      .queue_sched_entry       (rq_entry),
      .queue_sched_valid       (rq_valid),
      .queue_sched_count       (rq_count)
  );

  cmb_txn_queue #(
      .Depth (Depth),
      .NumReq(2)
  ) u_wr_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_queue_ins_valid   (wq_ins_valid),
      .sched_queue_ins_entry   (wq_ins_entry),
      .queue_sched_ins_idx     (wq_ins_idx),
      .sched_queue_free        (wq_done),
      .sched_queue_dep_done    (wq_done),
      .sched_queue_latest_clear(wq_latest_clear),
      .sched_queue_act_valid   (issue_act_valid),
      .sched_queue_act_bank    (issue_act_bank),
      .sched_queue_act_row     (issue_act_row),
      .sched_queue_close       (issue_close),
      .sched_queue_mbuf_set    (merge_rd_placed),
      .sched_queue_mbuf_idx    (rq_cas_entry.partner),
      .sched_queue_mbuf_buf    (mbuf_alloc),
      .sched_queue_oldest_req  (wq_oldest_req),
      .queue_sched_oldest      (wq_oldest),
      .queue_sched_entry       (wq_entry),
      .queue_sched_valid       (wq_valid),
      .queue_sched_count       (wq_count)
  );

  // Space after this cycle's insertion
  assign sched_arb_rd_free = (QueueIdxW + 1)'(Depth) - rq_count - (QueueIdxW + 1)'(rq_ins_valid);
  assign sched_arb_wr_free = (QueueIdxW + 1)'(Depth) - wq_count - (QueueIdxW + 1)'(wq_ins_valid);

  // ---------------------------------------------------------------------------
  // Stage one: eligibility
  // ---------------------------------------------------------------------------

  logic                      dir_wr_q;
  logic                      read_protect_q;
  entry_vec_t                rq_ready;
  entry_vec_t                wq_ready;
  entry_vec_t                rd_cas_s2;
  entry_vec_t                wr_cas_s2;
  entry_vec_t                rd_act_s2;
  entry_vec_t                wr_act_s2;
  logic       [NumBanks-1:0] rd_pre_s2;
  logic       [NumBanks-1:0] wr_pre_s2;
  logic                      rd_avail_s2;
  logic                      wr_avail_s2;
  cmb_slot_t                 maint_s2;
  logic       [NumBanks-1:0] maint_banks_s2;

  cmb_sched_elig #(
      .Depth(Depth)
  ) u_elig (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .rq_entry           (rq_entry),
      .wq_entry           (wq_entry),
      .mbuf_busy          (mbuf_busy_q),
      .dp_sched_mbuf_ready(dp_sched_mbuf_ready),
      .dir_wr             (dir_wr_q),
      .timing_sched_ready (timing_sched_ready),
      .ref_sched_req      (ref_sched_req),
      .pick_q             (pick_q),
      .pack_issue_s3      (pack_issue_s3),
      .cas_late_s3        (cas_late_q),
      .elig_rq_ready      (rq_ready),
      .elig_wq_ready      (wq_ready),
      .elig_rd_cas_s2     (rd_cas_s2),
      .elig_wr_cas_s2     (wr_cas_s2),
      .elig_rd_act_s2     (rd_act_s2),
      .elig_wr_act_s2     (wr_act_s2),
      .elig_rd_pre_s2     (rd_pre_s2),
      .elig_wr_pre_s2     (wr_pre_s2),
      .elig_rd_avail_s2   (rd_avail_s2),
      .elig_wr_avail_s2   (wr_avail_s2),
      .elig_miss_wait_q   (miss_wait_q),
      .elig_maint_s2      (maint_s2),
      .elig_maint_banks_s2(maint_banks_s2)
  );

  // ---------------------------------------------------------------------------
  // Stage two: direction and select
  // ---------------------------------------------------------------------------


  cmb_sched_turn u_turn (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .wq_count           (wq_count),
      .rd_avail_s2        (rd_avail_s2),
      .wr_avail_s2        (wr_avail_s2),
      .cas_placed         (cas_placed),
      .cas_placed_wr      (cas_wr_q),
      .turn_dir_wr_q      (dir_wr_q),
      .turn_read_protect_q(read_protect_q)
  );

  // Entries whose CAS is in stage three
  entry_vec_t rd_in_s3;
  entry_vec_t wr_in_s3;

  always_comb begin
    rd_in_s3 = '0;
    wr_in_s3 = '0;
    rd_in_s3[cas_idx_q[DepthW-1:0]] = pick_q[PICK_CAS].valid && !cas_wr_q;
    wr_in_s3[cas_idx_q[DepthW-1:0]] = pick_q[PICK_CAS].valid && cas_wr_q;
  end

  // Merge reads need a buffer beyond the one a merge RD in stage three takes
  logic                           merge_ok;
  logic                           traffic_ok;
  logic [$clog2(MergeBufs+1)-1:0] mbuf_free;

  always_comb begin
    mbuf_free = '0;
    for (int b = 0; b < MergeBufs; b++) mbuf_free += ($clog2(MergeBufs + 1))'(!mbuf_busy_q[b]);
  end

  assign merge_ok = mbuf_free > ($clog2(
      MergeBufs + 1
  ))'(pick_q[PICK_CAS].valid && !cas_wr_q && cas_merge_q);
  assign traffic_ok = !init_sched_hold;

  // Stage one already left out the picks of two cycles ago, so only the picks
  // now in stage three are masked here. Among CAS candidates, those outside the
  // bank group of the CAS before them are preferred.
  entry_vec_t rd_cas_req;
  entry_vec_t wr_cas_req;
  entry_vec_t rd_cas_fresh;
  entry_vec_t wr_cas_fresh;
  entry_vec_t rd_act_req;
  entry_vec_t wr_act_req;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      logic parity_ok;
      rd_cas_req[e] = rd_cas_s2[e] && rq_valid[e] && !rd_in_s3[e] &&
                      !(pick_q[PICK_CAS].valid && rq_entry[e].req.bg == pick_q[PICK_CAS].bg) &&
                      (!rq_entry[e].merge || merge_ok);
      rd_cas_fresh[e] = rd_cas_req[e] && !(cas_old_valid_q && rq_entry[e].req.bg == cas_old_bg_q);
      rd_act_req[e] = rd_act_s2[e] && rq_valid[e] &&
                      !(pick_q[PICK_ACT].valid && rq_entry[e].req.bg == pick_q[PICK_ACT].bg);

      // Fetch parity of the WR's data cycle, checked one cycle ahead
      parity_ok = wq_entry[e].req.scrub ||
                  !(cycle_parity ^ cfg.wr_dly[0] ^ wq_entry[e].req.port[0] ^ ScIndex[0]);
      wr_cas_req[e] = wr_cas_s2[e] && wq_valid[e] && !wr_in_s3[e] && parity_ok &&
                      !(pick_q[PICK_CAS].valid && wq_entry[e].req.bg == pick_q[PICK_CAS].bg);
      wr_cas_fresh[e] = wr_cas_req[e] && !(cas_old_valid_q && wq_entry[e].req.bg == cas_old_bg_q);
      wr_act_req[e] = wr_act_s2[e] && wq_valid[e] &&
                      !(pick_q[PICK_ACT].valid && wq_entry[e].req.bg == pick_q[PICK_ACT].bg);
    end
  end

  assign rq_oldest_req[0] = rd_cas_fresh != '0 ? rd_cas_fresh : rd_cas_req;
  assign wq_oldest_req[0] = wr_cas_fresh != '0 ? wr_cas_fresh : wr_cas_req;
  assign rq_oldest_req[1] = rd_act_req;
  assign wq_oldest_req[1] = wr_act_req;

  // Winners
  cmb_queue_entry_t                 cas_entry;
  cmb_queue_entry_t                 act_entry;
  logic             [QueueIdxW-1:0] cas_idx;
  logic                             cas_found;
  logic                             act_found;
  logic                             act_from_wr;

  always_comb begin
    cmb_queue_entry_t rd_cas;
    cmb_queue_entry_t wr_cas;
    cmb_queue_entry_t rd_act;
    cmb_queue_entry_t wr_act;
    logic [QueueIdxW-1:0] rd_idx;
    logic [QueueIdxW-1:0] wr_idx;
    rd_cas = '0;
    wr_cas = '0;
    rd_act = '0;
    wr_act = '0;
    rd_idx = '0;
    wr_idx = '0;
    for (int e = 0; e < Depth; e++) begin
      if (rq_oldest[0][e]) begin
        rd_cas |= rq_entry[e];
        rd_idx |= QueueIdxW'(e);
      end
      if (wq_oldest[0][e]) begin
        wr_cas |= wq_entry[e];
        wr_idx |= QueueIdxW'(e);
      end
      if (rq_oldest[1][e]) rd_act |= rq_entry[e];
      if (wq_oldest[1][e]) wr_act |= wq_entry[e];
    end

    cas_entry = dir_wr_q ? wr_cas : rd_cas;
    cas_idx   = dir_wr_q ? wr_idx : rd_idx;
    cas_found = dir_wr_q ? wq_oldest[0] != '0 : rq_oldest[0] != '0;

    // The current direction opens its banks first
    if (dir_wr_q) act_from_wr = wq_oldest[1] != '0 || rq_oldest[1] == '0;
    else act_from_wr = rq_oldest[1] == '0;
    act_found = rq_oldest[1] != '0 || wq_oldest[1] != '0;
    act_entry = act_from_wr ? wr_act : rd_act;
  end

  // PRE to the lowest-numbered bank that wants closing and was not picked lately
  logic [NumBanks-1:0] recent_banks;
  logic [NumBanks-1:0] recent_row_banks;
  logic [NumBanks-1:0] pre_cand;
  logic                pre_found;
  logic [   BankW-1:0] pre_bank;

  always_comb begin
    recent_banks     = '0;
    recent_row_banks = '0;
    for (int p = 0; p <= int'(PICK_PRE); p++) begin
      if (pick_q[p].valid) recent_banks[{pick_q[p].bg, pick_q[p].ba}] = 1'b1;
      if (pick_prev_q[p].valid) recent_banks[{pick_prev_q[p].bg, pick_prev_q[p].ba}] = 1'b1;
    end
    for (int p = 0; p <= int'(PICK_ACT); p++) begin
      if (pick_q[p].valid) recent_row_banks[{pick_q[p].bg, pick_q[p].ba}] = 1'b1;
      if (pick_prev_q[p].valid) recent_row_banks[{pick_prev_q[p].bg, pick_prev_q[p].ba}] = 1'b1;
    end
    pre_cand  = (dir_wr_q ? wr_pre_s2 : rd_pre_s2) & ~recent_banks;
    pre_found = pre_cand != '0;
    pre_bank  = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (pre_cand[b]) pre_bank = BankW'(b);
    end
  end

  // Picks. A maintenance command waits until no CAS or ACT of the last two
  // cycles falls in its banks, and until its last pick has reached the
  // refresh manager.
  logic maint_pick;
  logic init_pick;
  logic cas_pick;

  assign maint_pick = traffic_ok && maint_s2.valid && !maint_ref_q && !maint_ref_prev_q &&
                      (maint_banks_s2 & recent_row_banks) == '0;
  assign init_pick = init_sched_hold && init_sched_cmd.valid && !maint_init_q;
  assign cas_pick = traffic_ok && cas_found && !(!dir_wr_q && dp_sched_tag_full);

  always_comb begin
    pick_d       = '0;
    cas_wr_d     = dir_wr_q;
    cas_idx_d    = cas_idx;
    cas_merge_d  = cas_entry.merge;
    maint_init_d = 1'b0;
    maint_ref_d  = 1'b0;

    if (cas_pick) begin
      pick_d[PICK_CAS].valid      = 1'b1;
      pick_d[PICK_CAS].cmd        = dir_wr_q ? CMD_WR : CMD_RD;
      pick_d[PICK_CAS].bg         = cas_entry.req.bg;
      pick_d[PICK_CAS].ba         = cas_entry.req.ba;
      pick_d[PICK_CAS].addr[10:4] = cas_entry.req.col;
    end

    if (traffic_ok && act_found) begin
      pick_d[PICK_ACT].valid = 1'b1;
      pick_d[PICK_ACT].cmd   = CMD_ACT;
      pick_d[PICK_ACT].bg    = act_entry.req.bg;
      pick_d[PICK_ACT].ba    = act_entry.req.ba;
      pick_d[PICK_ACT].addr  = act_entry.req.row;
    end

    if (traffic_ok && pre_found) begin
      pick_d[PICK_PRE].valid = 1'b1;
      pick_d[PICK_PRE].cmd   = CMD_PRE;
      pick_d[PICK_PRE].bg    = pre_bank[BankW-1:BaW];
      pick_d[PICK_PRE].ba    = pre_bank[BaW-1:0];
    end

    if (init_pick) begin
      pick_d[PICK_MAINT] = init_sched_cmd;
      maint_init_d       = 1'b1;
    end else if (maint_pick) begin
      pick_d[PICK_MAINT] = maint_s2;
      maint_ref_d        = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q           <= '0;
      pick_prev_q      <= '0;
      cas_wr_q         <= 1'b0;
      cas_idx_q        <= '0;
      cas_merge_q      <= 1'b0;
      cas_late_q       <= 1'b0;
      maint_init_q     <= 1'b0;
      maint_ref_q      <= 1'b0;
      maint_ref_prev_q <= 1'b0;
      cas_old_valid_q  <= 1'b0;
      cas_old_bg_q     <= '0;
    end else begin
      pick_q           <= pick_d;
      pick_prev_q      <= pick_q;
      cas_wr_q         <= cas_wr_d;
      cas_idx_q        <= cas_idx_d;
      cas_merge_q      <= cas_merge_d;
      cas_late_q       <= cas_entry.late;
      maint_init_q     <= maint_init_d;
      maint_ref_q      <= maint_ref_d;
      maint_ref_prev_q <= maint_ref_q;
      cas_old_valid_q  <= pick_prev_q[PICK_CAS].valid;
      cas_old_bg_q     <= pick_prev_q[PICK_CAS].bg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage three: auto-precharge and late masks
  // ---------------------------------------------------------------------------

  // The CAS closes its row when no other ready entry hits it and either a
  // ready miss waits on the bank or the page policy is close-page.
  logic cas_other_hit;
  logic cas_miss_waits;
  logic cas_ap;

  always_comb begin
    cas_other_hit  = 1'b0;
    cas_miss_waits = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      logic rq_same;
      logic wq_same;
      rq_same = rq_entry[e].req.bg == pick_q[PICK_CAS].bg &&
                rq_entry[e].req.ba == pick_q[PICK_CAS].ba;
      wq_same = wq_entry[e].req.bg == pick_q[PICK_CAS].bg &&
                wq_entry[e].req.ba == pick_q[PICK_CAS].ba;
      cas_other_hit |= rq_same && rq_ready[e] && rq_entry[e].row_hit && !rd_in_s3[e];
      cas_other_hit |= wq_same && wq_ready[e] && wq_entry[e].row_hit && !wr_in_s3[e];
      cas_miss_waits |= rq_same && rq_ready[e] && !rq_entry[e].row_hit;
      cas_miss_waits |= wq_same && wq_ready[e] && !wq_entry[e].row_hit;
    end
    cas_ap = !cas_other_hit && (cfg.page_close || cas_miss_waits);
  end

  // The tag FIFO, the command list and activate blocking can stop a pick that
  // is already registered, and the entry then simply stays queued.
  always_comb begin
    sched_pack_pick_s3 = pick_q;
    sched_pack_pick_s3[PICK_CAS].ap = cas_ap;
    if (!traffic_ok) begin
      sched_pack_pick_s3[PICK_CAS].valid = 1'b0;
      sched_pack_pick_s3[PICK_ACT].valid = 1'b0;
      sched_pack_pick_s3[PICK_PRE].valid = 1'b0;
      if (maint_ref_q) sched_pack_pick_s3[PICK_MAINT].valid = 1'b0;
    end
    if (dp_sched_tag_full && !cas_wr_q) sched_pack_pick_s3[PICK_CAS].valid = 1'b0;
    if (ref_sched_req.act_block[{pick_q[PICK_ACT].bg, pick_q[PICK_ACT].ba}]) begin
      sched_pack_pick_s3[PICK_ACT].valid = 1'b0;
    end
  end

  assign sched_init_cmd_done = maint_init_q && pack_issue_s3[PICK_MAINT].valid;


  // ---------------------------------------------------------------------------
  // Read tag and write descriptor for the cycle the CAS is on the slots
  // ---------------------------------------------------------------------------

  cmb_rd_tag_t   rd_tag_d;
  cmb_wr_issue_t wr_issue_d;

  always_comb begin
    rd_tag_d       = '0;
    rd_tag_d.valid = rd_placed;
    if (rq_cas_entry.merge) rd_tag_d.dest = rq_cas_entry.req.scrub ? DEST_SCRUB : DEST_MERGE;
    else rd_tag_d.dest = DEST_PORT;
    rd_tag_d.port         = rq_cas_entry.req.port;
    rd_tag_d.rslot        = rq_cas_entry.req.rslot;
    rd_tag_d.mbuf         = mbuf_alloc;
    rd_tag_d.bg           = rq_cas_entry.req.bg;
    rd_tag_d.ba           = rq_cas_entry.req.ba;
    rd_tag_d.row          = rq_cas_entry.req.row;
    rd_tag_d.col          = rq_cas_entry.req.col;

    wr_issue_d            = '0;
    wr_issue_d.valid      = wr_placed;
    wr_issue_d.port       = wq_cas_entry.req.port;
    wr_issue_d.wbuf       = wq_cas_entry.req.wbuf;
    wr_issue_d.partial    = wq_cas_entry.req.partial;
    wr_issue_d.strobe_idx = wq_cas_entry.req.strobe_idx;
    wr_issue_d.scrub      = wq_cas_entry.req.scrub;
    wr_issue_d.mbuf       = wq_cas_entry.mbuf;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dp_rd_tag   <= '0;
      sched_dp_wr_issue <= '0;
    end else begin
      sched_dp_rd_tag   <= rd_tag_d;
      sched_dp_wr_issue <= wr_issue_d;
    end
  end

  assign sched_idle = rq_count == '0 && wq_count == '0 && !ins_valid &&
                      !pick_q[PICK_CAS].valid && !pick_q[PICK_ACT].valid &&
                      !pick_q[PICK_PRE].valid && !pick_q[PICK_MAINT].valid &&
                      !sched_dp_rd_tag.valid && !sched_dp_wr_issue.valid;

  // Unused request fields
  logic unused;
  assign unused = ^{cfg, mbuf_alloc_valid, rq_cas_entry, wq_cas_entry, cas_entry, act_entry,
                    read_protect_q, NumPorts[0]};

endmodule
