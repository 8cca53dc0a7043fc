// Scheduler of one subchannel: a read and a write queue and three stages from
// eligibility to placement. Stage one registers which entries could take a CAS
// or an ACT, stage two picks first-ready oldest-first over the age matrices (CAS
// in the current direction, preferring a fresh bank group, ACT in either) plus a
// PRE and a maintenance command per bank, and stage three is the packer. The
// packer's report frees entries, clears dependants, moves row-hit bits and
// allocates merge buffers. What only the issued entry needs sits in register
// files read at the pick, and cmb_sched_issue builds stage three from them.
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

    // Bank state and timing legality, and the open row of the inserted bank
    input cmb_bank_ready_t            timing_sched_ready,
    input logic            [RowW-1:0] timing_sched_ins_row,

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

  logic                                            rq_ins_valid;
  cmb_queue_entry_t                                rq_ins_entry;
  logic             [QueueIdxW-1:0]                rq_ins_idx;
  entry_vec_t                                      rq_free;
  logic             [          1:0][    Depth-1:0] rq_oldest_req;
  logic             [          1:0][    Depth-1:0] rq_oldest;
  cmb_queue_entry_t [    Depth-1:0]                rq_entry;
  entry_vec_t                                      rq_valid;
  logic             [  QueueIdxW:0]                rq_count;

  logic                                            wq_ins_valid;
  cmb_queue_entry_t                                wq_ins_entry;
  logic             [QueueIdxW-1:0]                wq_ins_idx;
  entry_vec_t                                      wq_done;
  entry_vec_t                                      wq_latest_clear;
  entry_vec_t                                      wq_drop;
  logic             [          1:0]                wq_done_valid;
  logic             [          1:0][QueueIdxW-1:0] wq_done_idx;
  logic             [          1:0][    Depth-1:0] wq_oldest_req;
  logic             [          1:0][    Depth-1:0] wq_oldest;
  cmb_queue_entry_t [    Depth-1:0]                wq_entry;
  entry_vec_t                                      wq_valid;
  logic             [  QueueIdxW:0]                wq_count;

  // Bank events from the packer report
  logic             [ NumPicks-1:0]                issue_placed;
  logic             [ NumPicks-1:0][    BankW-1:0] issue_bank;
  logic             [ NumPicks-1:0]                issue_act;
  logic             [ NumPicks-1:0]                issue_close_bank;
  logic             [ NumPicks-1:0]                issue_close_index;
  logic             [ NumPicks-1:0]                issue_close_all;
  logic             [     RowW-1:0]                issue_act_row;

  // Merge buffers
  logic             [MergeBufs-1:0]                mbuf_busy_q;
  logic             [MergeBufs-1:0]                mbuf_busy_d;
  logic             [MergeBufW-1:0]                mbuf_alloc;
  logic                                            mbuf_alloc_valid;
  logic                                            merge_rd_placed;

  // Stage three state (the registered picks)
  cmb_slot_t        [ NumPicks-1:0]                pick_q;
  cmb_slot_t        [ NumPicks-1:0]                pick_d;
  cmb_slot_t        [ NumPicks-1:0]                pick_prev_q;
  logic                                            cas_wr_q;
  logic             [QueueIdxW-1:0]                cas_idx_q;
  logic                                            cas_merge_q;
  logic                                            cas_late_q;
  logic                                            maint_init_q;
  logic                                            maint_init_d;
  logic                                            maint_ref_q;
  logic                                            maint_ref_d;
  logic                                            maint_ref_prev_q;
  logic                                            cas_old_valid_q;
  logic             [      BgW-1:0]                cas_old_bg_q;
  logic                                            cas_placed;
  logic                                            rd_placed;
  logic                                            wr_placed;

  // Stage two winners and the merge partner of the read in stage three
  logic             [QueueIdxW-1:0]                rd_cas_idx;
  logic             [QueueIdxW-1:0]                wr_cas_idx;
  logic             [   DepthW-1:0]                rd_act_idx;
  logic             [   DepthW-1:0]                wr_act_idx;
  logic                                            rd_cas_found;
  logic                                            wr_cas_found;
  logic                                            rd_act_found;
  logic                                            wr_act_found;
  logic             [QueueIdxW-1:0]                rd_partner;
  logic                                            act_wr_q;
  logic                                            act_wr_d;

  // ---------------------------------------------------------------------------
  // Packer report
  // ---------------------------------------------------------------------------

  assign cas_placed = pack_issue_s3[PICK_CAS].valid;
  assign rd_placed  = cas_placed && !cas_wr_q;
  assign wr_placed  = cas_placed && cas_wr_q;

  // The report's command fields are the picks' own and only its valid bits
  // depend on placement, which ends late in the cycle. Each bank event is
  // therefore decoded from the command alone and gated by its placed bit where
  // it is used. At most one pick carries an ACT, so its row is chosen by command.
  always_comb begin
    issue_act_row = '0;
    for (int p = 0; p < NumPicks; p++) begin
      issue_placed[p]      = pack_issue_s3[p].valid;
      issue_bank[p]        = {pack_issue_s3[p].bg, pack_issue_s3[p].ba};
      issue_act[p]         = 1'b0;
      issue_close_bank[p]  = 1'b0;
      issue_close_index[p] = 1'b0;
      issue_close_all[p]   = 1'b0;
      unique case (pack_issue_s3[p].cmd)
        CMD_ACT: begin
          issue_act[p]  = 1'b1;
          issue_act_row = pack_issue_s3[p].row;
        end
        CMD_RD, CMD_WR: issue_close_bank[p] = pack_issue_s3[p].ap;
        CMD_PRE: issue_close_bank[p] = 1'b1;
        // Refresh management closes its banks too
        CMD_PREA, CMD_REFAB, CMD_RFMAB, CMD_SRE: issue_close_all[p] = 1'b1;
        CMD_PRESB, CMD_REFSB, CMD_RFMSB: issue_close_index[p] = 1'b1;
        default: ;
      endcase
    end
  end

  // Read entries leave at their RD
  always_comb begin
    rq_free = '0;
    rq_free[cas_idx_q[DepthW-1:0]] = rd_placed;
  end

  // Write entries leave at their WR or when their scrub is dropped
  always_comb begin
    wq_done_idx[1] = '0;
    for (int e = 0; e < Depth; e++) begin
      wq_drop[e] = dp_sched_scrub_drop && wq_entry[e].valid && wq_entry[e].scrub &&
                   wq_entry[e].mbuf_valid && wq_entry[e].mbuf == dp_sched_scrub_drop_mbuf;
      if (wq_drop[e]) wq_done_idx[1] |= QueueIdxW'(e);
    end
    wq_done = wq_drop;
    wq_done[cas_idx_q[DepthW-1:0]] |= wr_placed;
    wq_done_valid[0] = wr_placed;
    wq_done_valid[1] = wq_drop != '0;
    wq_done_idx[0]   = cas_idx_q;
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
                     wq_entry[e].bg == ins.bg && wq_entry[e].ba == ins.ba &&
                     wq_entry[e].row == ins.row && wq_entry[e].col == ins.col;
      if (ins_match[e]) ins_dep_idx |= QueueIdxW'(e);
    end
    ins_dep_valid = |ins_match;
  end

  // Open row as of the end of this cycle, with the placed bits gating last
  logic [NumPicks-1:0] ins_act_at;
  logic [NumPicks-1:0] ins_close_at;

  always_comb begin
    for (int p = 0; p < NumPicks; p++) begin
      logic bank_match;
      logic index_match;
      bank_match = issue_bank[p] == ins_bank;
      index_match = issue_bank[p][BaW-1:0] == ins.ba;
      ins_act_at[p] = issue_act[p] && bank_match;
      ins_close_at[p] = issue_close_all[p] || (issue_close_index[p] && index_match) ||
                        (issue_close_bank[p] && bank_match);
    end
  end

  // The timing engine read the row with the arbiter's grant a cycle ago, so it is
  // the row of ins_bank at the start of this cycle
  always_comb begin
    ins_bank_open = timing_sched_ready.open[ins_bank];
    ins_row_hit   = ins_bank_open && timing_sched_ins_row == ins.row;
    if ((ins_close_at & issue_placed) != '0) ins_row_hit = 1'b0;
    if ((ins_act_at & issue_placed) != '0) ins_row_hit = issue_act_row == ins.row;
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
    rq_ins_entry.bg        = ins.bg;
    rq_ins_entry.ba        = ins.ba;
    rq_ins_entry.row       = ins.row;
    rq_ins_entry.row_hit   = ins_row_hit;
    rq_ins_entry.late      = ins_late;
    rq_ins_entry.dep_valid = ins_dep_valid;
    rq_ins_entry.dep_idx   = ins_dep_idx;
    rq_ins_entry.merge     = ins.write;

    wq_ins_entry           = rq_ins_entry;
    wq_ins_entry.merge     = 1'b0;
    wq_ins_entry.col       = ins.col;
    wq_ins_entry.latest    = 1'b1;
    wq_ins_entry.partial   = ins.partial;
    wq_ins_entry.scrub     = ins.scrub;
    wq_ins_entry.port_odd  = ins.port[0];
  end

  assign wq_latest_clear = wq_ins_valid ? ins_match : '0;

  cmb_txn_queue #(
      .Depth (Depth),
      .NumReq(2),
      .Write (1'b0)
  ) u_rd_queue (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_queue_ins_valid       (rq_ins_valid),
      .sched_queue_ins_entry       (rq_ins_entry),
      .queue_sched_ins_idx         (rq_ins_idx),
      .sched_queue_free            (rq_free),
      .sched_queue_done_valid      (wq_done_valid),
      .sched_queue_done_idx        (wq_done_idx),
      .sched_queue_latest_clear    ('0),
      .sched_queue_placed          (issue_placed),
      .sched_queue_pick_bank       (issue_bank),
      .sched_queue_pick_act        (issue_act),
      .sched_queue_pick_close_bank (issue_close_bank),
      .sched_queue_pick_close_index(issue_close_index),
      .sched_queue_pick_close_all  (issue_close_all),
      .sched_queue_act_row         (issue_act_row),
      .sched_queue_mbuf_set        (1'b0),
      .sched_queue_mbuf_idx        ('0),
      .sched_queue_mbuf_buf        ('0),
      .sched_queue_oldest_req      (rq_oldest_req),
      .queue_sched_oldest          (rq_oldest),
      .queue_sched_entry           (rq_entry),
      .queue_sched_valid           (rq_valid),
      .queue_sched_count           (rq_count)
  );

  cmb_txn_queue #(
      .Depth (Depth),
      .NumReq(2),
      .Write (1'b1)
  ) u_wr_queue (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_queue_ins_valid       (wq_ins_valid),
      .sched_queue_ins_entry       (wq_ins_entry),
      .queue_sched_ins_idx         (wq_ins_idx),
      .sched_queue_free            (wq_done),
      .sched_queue_done_valid      (wq_done_valid),
      .sched_queue_done_idx        (wq_done_idx),
      .sched_queue_latest_clear    (wq_latest_clear),
      .sched_queue_placed          (issue_placed),
      .sched_queue_pick_bank       (issue_bank),
      .sched_queue_pick_act        (issue_act),
      .sched_queue_pick_close_bank (issue_close_bank),
      .sched_queue_pick_close_index(issue_close_index),
      .sched_queue_pick_close_all  (issue_close_all),
      .sched_queue_act_row         (issue_act_row),
      .sched_queue_mbuf_set        (merge_rd_placed),
      .sched_queue_mbuf_idx        (rd_partner),
      .sched_queue_mbuf_buf        (mbuf_alloc),
      .sched_queue_oldest_req      (wq_oldest_req),
      .queue_sched_oldest          (wq_oldest),
      .queue_sched_entry           (wq_entry),
      .queue_sched_valid           (wq_valid),
      .queue_sched_count           (wq_count)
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
                      !(pick_q[PICK_CAS].valid && rq_entry[e].bg == pick_q[PICK_CAS].bg) &&
                      (!rq_entry[e].merge || merge_ok);
      rd_cas_fresh[e] = rd_cas_req[e] && !(cas_old_valid_q && rq_entry[e].bg == cas_old_bg_q);
      rd_act_req[e] = rd_act_s2[e] && rq_valid[e] &&
                      !(pick_q[PICK_ACT].valid && rq_entry[e].bg == pick_q[PICK_ACT].bg);

      // Fetch parity of the WR's data cycle, checked one cycle ahead
      parity_ok = wq_entry[e].scrub ||
                  !(cycle_parity ^ cfg.wr_dly[ScIndex/2][0] ^ wq_entry[e].port_odd ^ ScIndex[0]);
      wr_cas_req[e] = wr_cas_s2[e] && wq_valid[e] && !wr_in_s3[e] && parity_ok &&
                      !(pick_q[PICK_CAS].valid && wq_entry[e].bg == pick_q[PICK_CAS].bg);
      wr_cas_fresh[e] = wr_cas_req[e] && !(cas_old_valid_q && wq_entry[e].bg == cas_old_bg_q);
      wr_act_req[e] = wr_act_s2[e] && wq_valid[e] &&
                      !(pick_q[PICK_ACT].valid && wq_entry[e].bg == pick_q[PICK_ACT].bg);
    end
  end

  assign rq_oldest_req[0] = rd_cas_fresh != '0 ? rd_cas_fresh : rd_cas_req;
  assign wq_oldest_req[0] = wr_cas_fresh != '0 ? wr_cas_fresh : wr_cas_req;
  assign rq_oldest_req[1] = rd_act_req;
  assign wq_oldest_req[1] = wr_act_req;

  // Winners. Only the bank and the flags that stage three needs are taken from
  // the flops, the rest of each pick comes from the register files.
  logic [BankW-1:0] rd_cas_bank;
  logic [BankW-1:0] wr_cas_bank;
  logic [BankW-1:0] rd_act_bank;
  logic [BankW-1:0] wr_act_bank;
  logic             rd_cas_merge;
  logic             rd_cas_late;
  logic             wr_cas_late;
  logic [BankW-1:0] cas_bank;
  logic [BankW-1:0] act_bank;
  logic             cas_found;
  logic             act_found;

  always_comb begin
    rd_cas_bank  = '0;
    wr_cas_bank  = '0;
    rd_act_bank  = '0;
    wr_act_bank  = '0;
    rd_cas_idx   = '0;
    wr_cas_idx   = '0;
    rd_act_idx   = '0;
    wr_act_idx   = '0;
    rd_cas_merge = 1'b0;
    rd_cas_late  = 1'b0;
    wr_cas_late  = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      if (rq_oldest[0][e]) begin
        rd_cas_bank |= {rq_entry[e].bg, rq_entry[e].ba};
        rd_cas_idx |= QueueIdxW'(e);
        rd_cas_merge |= rq_entry[e].merge;
        rd_cas_late |= rq_entry[e].late;
      end
      if (wq_oldest[0][e]) begin
        wr_cas_bank |= {wq_entry[e].bg, wq_entry[e].ba};
        wr_cas_idx |= QueueIdxW'(e);
        wr_cas_late |= wq_entry[e].late;
      end
      if (rq_oldest[1][e]) begin
        rd_act_bank |= {rq_entry[e].bg, rq_entry[e].ba};
        rd_act_idx |= DepthW'(e);
      end
      if (wq_oldest[1][e]) begin
        wr_act_bank |= {wq_entry[e].bg, wq_entry[e].ba};
        wr_act_idx |= DepthW'(e);
      end
    end
    rd_cas_found = rq_oldest[0] != '0;
    wr_cas_found = wq_oldest[0] != '0;
    rd_act_found = rq_oldest[1] != '0;
    wr_act_found = wq_oldest[1] != '0;

    cas_bank = dir_wr_q ? wr_cas_bank : rd_cas_bank;
    cas_found = dir_wr_q ? wr_cas_found : rd_cas_found;

    // The current direction opens its banks first
    if (dir_wr_q) act_wr_d = wr_act_found || !rd_act_found;
    else act_wr_d = !rd_act_found;
    act_found = rd_act_found || wr_act_found;
    act_bank  = act_wr_d ? wr_act_bank : rd_act_bank;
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
    maint_init_d = 1'b0;
    maint_ref_d  = 1'b0;

    if (cas_pick) begin
      pick_d[PICK_CAS].valid = 1'b1;
      pick_d[PICK_CAS].cmd   = dir_wr_q ? CMD_WR : CMD_RD;
      pick_d[PICK_CAS].bg    = cas_bank[BankW-1:BaW];
      pick_d[PICK_CAS].ba    = cas_bank[BaW-1:0];
    end

    if (traffic_ok && act_found) begin
      pick_d[PICK_ACT].valid = 1'b1;
      pick_d[PICK_ACT].cmd   = CMD_ACT;
      pick_d[PICK_ACT].bg    = act_bank[BankW-1:BaW];
      pick_d[PICK_ACT].ba    = act_bank[BaW-1:0];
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
      act_wr_q         <= 1'b0;
      maint_init_q     <= 1'b0;
      maint_ref_q      <= 1'b0;
      maint_ref_prev_q <= 1'b0;
      cas_old_valid_q  <= 1'b0;
      cas_old_bg_q     <= '0;
    end else begin
      pick_q           <= pick_d;
      pick_prev_q      <= pick_q;
      cas_wr_q         <= dir_wr_q;
      cas_idx_q        <= dir_wr_q ? wr_cas_idx : rd_cas_idx;
      cas_merge_q      <= !dir_wr_q && rd_cas_merge;
      cas_late_q       <= dir_wr_q ? wr_cas_late : rd_cas_late;
      act_wr_q         <= act_wr_d;
      maint_init_q     <= maint_init_d;
      maint_ref_q      <= maint_ref_d;
      maint_ref_prev_q <= maint_ref_q;
      cas_old_valid_q  <= pick_prev_q[PICK_CAS].valid;
      cas_old_bg_q     <= pick_prev_q[PICK_CAS].bg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage three
  // ---------------------------------------------------------------------------

  cmb_sched_issue #(
      .Depth(Depth)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .rq_entry          (rq_entry),
      .wq_entry          (wq_entry),
      .rq_ready          (rq_ready),
      .wq_ready          (wq_ready),
      .rd_in_s3          (rd_in_s3),
      .wr_in_s3          (wr_in_s3),
      .pick_q            (pick_q),
      .cas_wr_q          (cas_wr_q),
      .cas_idx_q         (cas_idx_q[DepthW-1:0]),
      .act_wr_q          (act_wr_q),
      .maint_ref_q       (maint_ref_q),
      .ins               (ins),
      .rq_ins_valid      (rq_ins_valid),
      .wq_ins_valid      (wq_ins_valid),
      .rq_ins_idx        (rq_ins_idx[DepthW-1:0]),
      .wq_ins_idx        (wq_ins_idx[DepthW-1:0]),
      .rd_cas_found      (rd_cas_found),
      .wr_cas_found      (wr_cas_found),
      .rd_act_found      (rd_act_found),
      .wr_act_found      (wr_act_found),
      .rd_cas_idx        (rd_cas_idx[DepthW-1:0]),
      .wr_cas_idx        (wr_cas_idx[DepthW-1:0]),
      .rd_act_idx        (rd_act_idx),
      .wr_act_idx        (wr_act_idx),
      .rd_partner        (rd_partner),
      .traffic_ok        (traffic_ok),
      .rd_placed         (rd_placed),
      .wr_placed         (wr_placed),
      .mbuf_alloc        (mbuf_alloc),
      .ref_act_block     (ref_sched_req.act_block),
      .dp_sched_tag_full (dp_sched_tag_full),
      .sched_pack_pick_s3(sched_pack_pick_s3),
      .sched_dp_rd_tag   (sched_dp_rd_tag),
      .sched_dp_wr_issue (sched_dp_wr_issue)
  );

  assign sched_init_cmd_done = maint_init_q && pack_issue_s3[PICK_MAINT].valid;

  assign sched_idle = rq_count == '0 && wq_count == '0 && !ins_valid &&
                      !pick_q[PICK_CAS].valid && !pick_q[PICK_ACT].valid &&
                      !pick_q[PICK_PRE].valid && !pick_q[PICK_MAINT].valid &&
                      !sched_dp_rd_tag.valid && !sched_dp_wr_issue.valid;

  // Unused request fields
  logic unused;
  assign unused = ^{cfg, mbuf_alloc_valid, read_protect_q, NumPorts[0]};

endmodule
