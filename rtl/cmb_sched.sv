// Scheduler of one subchannel: a read and a write queue, three stages from
// eligibility to placement. Stage one registers per-entry eligibility from the
// timing engine's registered bank state, stage two takes the oldest entry of the
// current direction (in order for now) and registers its command, and stage
// three is the packer, whose report frees entries, clears dependants, moves
// row-hit bits and allocates merge buffers. Refresh and the command list go out
// through the maintenance pick.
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
  logic             [          0:0][Depth-1:0] rq_oldest_req;
  logic             [          0:0][Depth-1:0] rq_oldest;
  cmb_queue_entry_t [    Depth-1:0]            rq_entry;
  entry_vec_t                                  rq_valid;
  logic             [  QueueIdxW:0]            rq_count;

  logic                                        wq_ins_valid;
  cmb_queue_entry_t                            wq_ins_entry;
  logic             [QueueIdxW-1:0]            wq_ins_idx;
  entry_vec_t                                  wq_done;
  entry_vec_t                                  wq_latest_clear;
  logic             [          0:0][Depth-1:0] wq_oldest_req;
  logic             [          0:0][Depth-1:0] wq_oldest;
  cmb_queue_entry_t [    Depth-1:0]            wq_entry;
  entry_vec_t                                  wq_valid;
  logic             [  QueueIdxW:0]            wq_count;

  // Bank events from the packer report
  logic                                        issue_act_valid;
  logic             [    BankW-1:0]            issue_act_bank;
  logic             [     RowW-1:0]            issue_act_row;
  logic             [ NumBanks-1:0]            issue_close;
  logic             [ NumBanks-1:0]            issue_touch;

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
  logic                                        maint_init_q;
  logic                                        maint_init_d;
  logic                                        maint_ref_q;
  logic                                        maint_ref_d;
  logic             [          1:0]            ref_recent_q;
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
    issue_touch     = '0;
    for (int p = 0; p < NumPicks; p++) begin
      logic [BankW-1:0] bank;
      bank = {pack_issue_s3[p].bg, pack_issue_s3[p].ba};
      if (pack_issue_s3[p].valid) begin
        unique case (pack_issue_s3[p].cmd)
          CMD_ACT: begin
            issue_act_valid   = 1'b1;
            issue_act_bank    = bank;
            issue_act_row     = pack_issue_s3[p].row;
            issue_touch[bank] = 1'b1;
          end
          CMD_RD, CMD_WR: begin
            issue_touch[bank] = 1'b1;
            if (pack_issue_s3[p].ap) issue_close[bank] = 1'b1;
          end
          CMD_PRE: issue_close[bank] = 1'b1;
          CMD_PREA, CMD_REFAB, CMD_SRE: issue_close = '1;
          CMD_PRESB, CMD_REFSB: begin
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

  assign rq_ins_valid = ins_valid && (!ins.write || ins.partial);
  assign wq_ins_valid = ins_valid && ins.write;

  always_comb begin
    rq_ins_entry           = '0;
    rq_ins_entry.valid     = 1'b1;
    rq_ins_entry.req       = ins;
    rq_ins_entry.row_hit   = ins_row_hit;
    rq_ins_entry.dep_valid = ins_dep_valid;
    rq_ins_entry.dep_idx   = ins_dep_idx;
    rq_ins_entry.merge     = ins.write;
    rq_ins_entry.partner   = wq_ins_idx;

    wq_ins_entry           = '0;
    wq_ins_entry.valid     = 1'b1;
    wq_ins_entry.req       = ins;
    wq_ins_entry.row_hit   = ins_row_hit;
    wq_ins_entry.dep_valid = ins_dep_valid;
    wq_ins_entry.dep_idx   = ins_dep_idx;
    wq_ins_entry.latest    = 1'b1;
    wq_ins_entry.partner   = rq_ins_idx;
  end

  assign wq_latest_clear = wq_ins_valid ? ins_match : '0;

  cmb_txn_queue #(
      .Depth (Depth),
      .NumReq(1)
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
      .NumReq(1)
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

  logic       [NumBanks-1:0]                   bank_open;
  logic       [NumBanks-1:0]                   hit_any;
  logic       [NumBanks-1:0]                   hit_two;
  logic       [NumBanks-1:0]                   miss_any;
  logic       [NumBanks-1:0]                   pre_want;
  logic       [NumBanks-1:0]                   timeout;
  logic       [NumBanks-1:0]                   capped;
  logic                                        ref_close;
  logic                                        queues_empty;
  entry_vec_t                                  rq_ready;
  entry_vec_t                                  wq_ready;

  // Stage two inputs
  entry_vec_t                                  rd_cand_s2;
  entry_vec_t                                  rd_cas_s2;
  entry_vec_t                                  rd_act_s2;
  entry_vec_t                                  rd_pre_s2;
  entry_vec_t                                  rd_ap_s2;
  entry_vec_t                                  wr_cand_s2;
  entry_vec_t                                  wr_cas_s2;
  entry_vec_t                                  wr_act_s2;
  entry_vec_t                                  wr_pre_s2;
  entry_vec_t                                  wr_ap_s2;
  logic                                        pre_bank_valid_s2;
  logic       [   BankW-1:0]                   pre_bank_s2;
  logic                                        ref_close_s2;
  logic                                        ref_urgent_s2;
  logic                                        refab_ok_s2;
  logic                                        rd_avail_s2;
  logic                                        wr_avail_s2;

  entry_vec_t                                  rd_cand_d;
  entry_vec_t                                  rd_cas_d;
  entry_vec_t                                  rd_act_d;
  entry_vec_t                                  rd_pre_d;
  entry_vec_t                                  rd_ap_d;
  entry_vec_t                                  wr_cand_d;
  entry_vec_t                                  wr_cas_d;
  entry_vec_t                                  wr_act_d;
  entry_vec_t                                  wr_pre_d;
  entry_vec_t                                  wr_ap_d;
  logic                                        pre_bank_valid_d;
  logic       [   BankW-1:0]                   pre_bank_d;

  // Page timeout and hit cap state
  logic       [NumBanks-1:0][PageTimeoutW-1:0] idle_q;
  logic                                        head_miss_valid_q;
  logic       [   BankW-1:0]                   head_miss_bank_q;
  logic       [    CapW-1:0]                   hit_count_q;

  assign bank_open    = timing_sched_ready.open;
  assign queues_empty = rq_count == '0 && wq_count == '0 && !ins_valid;
  assign ref_close    = ref_sched_req.pending && (ref_sched_req.urgent || queues_empty);

  // Entries free of dependency and buffer waits. Only these may drive a row decision.
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      rq_ready[e] = rq_entry[e].valid && !rq_entry[e].dep_valid &&
                    (!rq_entry[e].merge || !(&mbuf_busy_q));
      wq_ready[e] = wq_entry[e].valid && !wq_entry[e].dep_valid &&
                    (!wq_entry[e].req.partial ||
                     (wq_entry[e].mbuf_valid && dp_sched_mbuf_ready[wq_entry[e].mbuf]));
    end
  end

  // Per-bank summaries over ready entries
  always_comb begin
    hit_any  = '0;
    hit_two  = '0;
    miss_any = '0;
    for (int e = 0; e < Depth; e++) begin
      logic [BankW-1:0] rbank;
      logic [BankW-1:0] wbank;
      rbank = {rq_entry[e].req.bg, rq_entry[e].req.ba};
      wbank = {wq_entry[e].req.bg, wq_entry[e].req.ba};
      if (rq_ready[e] && rq_entry[e].row_hit) begin
        hit_two[rbank] = hit_two[rbank] | hit_any[rbank];
        hit_any[rbank] = 1'b1;
      end
      if (wq_ready[e] && wq_entry[e].row_hit) begin
        hit_two[wbank] = hit_two[wbank] | hit_any[wbank];
        hit_any[wbank] = 1'b1;
      end
      if (rq_ready[e] && !rq_entry[e].row_hit) miss_any[rbank] = 1'b1;
      if (wq_ready[e] && !wq_entry[e].row_hit) miss_any[wbank] = 1'b1;
    end
  end

  // Banks to close, and the one whose PRE goes to stage two
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      timeout[b] = cfg.page_timeout != '0 && idle_q[b] >= cfg.page_timeout;
      capped[b]  = head_miss_valid_q && head_miss_bank_q == BankW'(b) && hit_count_q >= cfg.hit_cap;
    end
    pre_want         = bank_open & ((timeout & ~hit_any) | capped | {NumBanks{ref_close}});
    pre_bank_valid_d = 1'b0;
    pre_bank_d       = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (pre_want[b] && timing_sched_ready.pre_ok[b]) begin
        pre_bank_valid_d = 1'b1;
        pre_bank_d       = BankW'(b);
      end
    end
  end

  // Entry commands. Banks being closed take no CAS or ACT, which keeps the
  // picks of one cycle in different banks.
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      logic [BankW-1:0] rbank;
      logic [BankW-1:0] wbank;
      rbank = {rq_entry[e].req.bg, rq_entry[e].req.ba};
      wbank = {wq_entry[e].req.bg, wq_entry[e].req.ba};

      rd_cand_d[e] = rq_ready[e];
      rd_cas_d[e] = rq_entry[e].row_hit && timing_sched_ready.rd_ok[rbank] && !pre_want[rbank];
      rd_act_d[e] = !bank_open[rbank] && timing_sched_ready.act_ok[rbank] && !ref_close;
      rd_pre_d[e]  = bank_open[rbank] && !rq_entry[e].row_hit && timing_sched_ready.pre_ok[rbank] &&
                     !pre_want[rbank];
      rd_ap_d[e] = !hit_two[rbank] && (cfg.page_close || miss_any[rbank]);

      wr_cand_d[e] = wq_ready[e];
      wr_cas_d[e] = wq_entry[e].row_hit && timing_sched_ready.wr_ok[wbank] && !pre_want[wbank];
      wr_act_d[e] = !bank_open[wbank] && timing_sched_ready.act_ok[wbank] && !ref_close;
      wr_pre_d[e]  = bank_open[wbank] && !wq_entry[e].row_hit && timing_sched_ready.pre_ok[wbank] &&
                     !pre_want[wbank];
      wr_ap_d[e] = !hit_two[wbank] && (cfg.page_close || miss_any[wbank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cand_s2        <= '0;
      rd_cas_s2         <= '0;
      rd_act_s2         <= '0;
      rd_pre_s2         <= '0;
      rd_ap_s2          <= '0;
      wr_cand_s2        <= '0;
      wr_cas_s2         <= '0;
      wr_act_s2         <= '0;
      wr_pre_s2         <= '0;
      wr_ap_s2          <= '0;
      pre_bank_valid_s2 <= 1'b0;
      pre_bank_s2       <= '0;
      ref_close_s2      <= 1'b0;
      ref_urgent_s2     <= 1'b0;
      refab_ok_s2       <= 1'b0;
      rd_avail_s2       <= 1'b0;
      wr_avail_s2       <= 1'b0;
    end else begin
      rd_cand_s2        <= rd_cand_d;
      rd_cas_s2         <= rd_cas_d;
      rd_act_s2         <= rd_act_d;
      rd_pre_s2         <= rd_pre_d;
      rd_ap_s2          <= rd_ap_d;
      wr_cand_s2        <= wr_cand_d;
      wr_cas_s2         <= wr_cas_d;
      wr_act_s2         <= wr_act_d;
      wr_pre_s2         <= wr_pre_d;
      wr_ap_s2          <= wr_ap_d;
      pre_bank_valid_s2 <= pre_bank_valid_d;
      pre_bank_s2       <= pre_bank_d;
      ref_close_s2      <= ref_close;
      ref_urgent_s2     <= ref_sched_req.pending && ref_sched_req.urgent;
      refab_ok_s2       <= timing_sched_ready.refab_ok;
      rd_avail_s2       <= |rq_ready;
      wr_avail_s2       <= |wq_ready;
    end
  end

  // Idle time of open banks with no ready hit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (!bank_open[b] || hit_any[b] || issue_touch[b]) idle_q[b] <= '0;
        else if (idle_q[b] != '1) idle_q[b] <= idle_q[b] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage two: direction and select
  // ---------------------------------------------------------------------------

  logic            dir_wr_q;
  logic            turn_hold_q;
  logic [CapW-1:0] starve_q;
  logic            turn;
  logic            cur_avail;
  logic            other_avail;
  logic            starved;
  logic            dir_cas_placed;

  assign cur_avail      = dir_wr_q ? wr_avail_s2 : rd_avail_s2;
  assign other_avail    = dir_wr_q ? rd_avail_s2 : wr_avail_s2;
  assign starved        = cfg.starve_cap != '0 && starve_q >= cfg.starve_cap;
  assign dir_cas_placed = cas_placed && cas_wr_q == dir_wr_q;

  // After a turn the new direction is kept until it has placed a CAS, so a
  // watermark cannot turn straight back and starve the other side.
  always_comb begin
    turn = 1'b0;
    if (!turn_hold_q && other_avail) begin
      if (dir_wr_q) turn = wq_count <= cfg.wq_low || !cur_avail || starved;
      else turn = wq_count >= cfg.wq_high || !cur_avail || starved;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_wr_q    <= 1'b0;
      turn_hold_q <= 1'b0;
      starve_q    <= '0;
    end else if (turn) begin
      dir_wr_q    <= !dir_wr_q;
      turn_hold_q <= 1'b1;
      starve_q    <= '0;
    end else begin
      if (dir_cas_placed || !cur_avail) turn_hold_q <= 1'b0;
      if (dir_cas_placed && other_avail && starve_q != '1) starve_q <= starve_q + 1'b1;
    end
  end

  // Banks and bank groups of the two previous cycles' picks
  logic [NumBanks-1:0] bank_mask;
  logic [   NumBg-1:0] cas_bg_mask;
  logic [   NumBg-1:0] act_bg_mask;
  logic                recent_cas_act;

  always_comb begin
    bank_mask      = '0;
    cas_bg_mask    = '0;
    act_bg_mask    = '0;
    recent_cas_act = 1'b0;
    for (int p = 0; p <= int'(PICK_PRE); p++) begin
      if (pick_q[p].valid) bank_mask[{pick_q[p].bg, pick_q[p].ba}] = 1'b1;
      if (pick_prev_q[p].valid) bank_mask[{pick_prev_q[p].bg, pick_prev_q[p].ba}] = 1'b1;
    end
    if (pick_q[PICK_CAS].valid) cas_bg_mask[pick_q[PICK_CAS].bg] = 1'b1;
    if (pick_prev_q[PICK_CAS].valid) cas_bg_mask[pick_prev_q[PICK_CAS].bg] = 1'b1;
    if (pick_q[PICK_ACT].valid) act_bg_mask[pick_q[PICK_ACT].bg] = 1'b1;
    if (pick_prev_q[PICK_ACT].valid) act_bg_mask[pick_prev_q[PICK_ACT].bg] = 1'b1;
    recent_cas_act = pick_q[PICK_CAS].valid || pick_q[PICK_ACT].valid ||
                     pick_prev_q[PICK_CAS].valid || pick_prev_q[PICK_ACT].valid;
  end

  // In-order head of each queue, never the entry whose CAS is in stage three
  entry_vec_t rd_in_s3;
  entry_vec_t wr_in_s3;
  entry_vec_t rd_head;
  entry_vec_t wr_head;

  always_comb begin
    rd_in_s3 = '0;
    wr_in_s3 = '0;
    rd_in_s3[cas_idx_q[DepthW-1:0]] = pick_q[PICK_CAS].valid && !cas_wr_q;
    wr_in_s3[cas_idx_q[DepthW-1:0]] = pick_q[PICK_CAS].valid && cas_wr_q;
  end

  assign rq_oldest_req[0] = rd_cand_s2 & rq_valid & ~rd_in_s3;
  assign wq_oldest_req[0] = wr_cand_s2 & wq_valid & ~wr_in_s3;
  assign rd_head          = rq_oldest[0];
  assign wr_head          = wq_oldest[0];

  // Per-entry masks
  entry_vec_t                           rd_cas_ok;
  entry_vec_t                           rd_act_ok;
  entry_vec_t                           rd_pre_ok;
  entry_vec_t                           wr_cas_ok;
  entry_vec_t                           wr_act_ok;
  entry_vec_t                           wr_pre_ok;
  logic                                 merge_ok;
  logic                                 traffic_ok;
  logic                                 cas_stop;
  logic       [$clog2(MergeBufs+1)-1:0] mbuf_free;

  always_comb begin
    mbuf_free = '0;
    for (int b = 0; b < MergeBufs; b++) mbuf_free += ($clog2(MergeBufs + 1))'(!mbuf_busy_q[b]);
  end

  // A merge RD in stage three holds a buffer already
  assign merge_ok = mbuf_free > ($clog2(
      MergeBufs + 1
  ))'(pick_q[PICK_CAS].valid && !cas_wr_q && cas_merge_q);
  assign traffic_ok = !init_sched_hold;
  assign cas_stop = ref_close_s2 && ref_urgent_s2;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      logic [BankW-1:0] rbank;
      logic [BankW-1:0] wbank;
      logic             parity_ok;
      rbank = {rq_entry[e].req.bg, rq_entry[e].req.ba};
      wbank = {wq_entry[e].req.bg, wq_entry[e].req.ba};

      rd_cas_ok[e] = rd_cas_s2[e] && !bank_mask[rbank] && !cas_bg_mask[rq_entry[e].req.bg] &&
                     (!rq_entry[e].merge || merge_ok);
      rd_act_ok[e] = rd_act_s2[e] && !bank_mask[rbank] && !act_bg_mask[rq_entry[e].req.bg];
      rd_pre_ok[e] = rd_pre_s2[e] && !bank_mask[rbank];

      // Fetch parity of the WR's data cycle, checked one cycle ahead
      parity_ok = wq_entry[e].req.scrub ||
                  !(cycle_parity ^ cfg.wr_dly[0] ^ wq_entry[e].req.port[0] ^ ScIndex[0]);
      wr_cas_ok[e] = wr_cas_s2[e] && !bank_mask[wbank] && !cas_bg_mask[wq_entry[e].req.bg] &&
                     parity_ok;
      wr_act_ok[e] = wr_act_s2[e] && !bank_mask[wbank] && !act_bg_mask[wq_entry[e].req.bg];
      wr_pre_ok[e] = wr_pre_s2[e] && !bank_mask[wbank];
    end
  end

  // Head fields
  cmb_queue_entry_t                 head_entry;
  logic                             head_ap;
  logic                             head_cas;
  logic                             head_act;
  logic                             head_pre;
  logic                             head_valid;
  logic                             head_wr;
  logic             [QueueIdxW-1:0] head_idx;

  always_comb begin
    cmb_queue_entry_t rd_sel;
    cmb_queue_entry_t wr_sel;
    logic [QueueIdxW-1:0] rd_idx;
    logic [QueueIdxW-1:0] wr_idx;
    rd_sel = '0;
    wr_sel = '0;
    rd_idx = '0;
    wr_idx = '0;
    for (int e = 0; e < Depth; e++) begin
      if (rd_head[e]) begin
        rd_sel |= rq_entry[e];
        rd_idx |= QueueIdxW'(e);
      end
      if (wr_head[e]) begin
        wr_sel |= wq_entry[e];
        wr_idx |= QueueIdxW'(e);
      end
    end
    head_wr    = dir_wr_q;
    head_entry = dir_wr_q ? wr_sel : rd_sel;
    head_idx   = dir_wr_q ? wr_idx : rd_idx;
    head_valid = dir_wr_q ? |wr_head : |rd_head;
    head_ap    = dir_wr_q ? |(wr_head & wr_ap_s2) : |(rd_head & rd_ap_s2);
    head_cas   = dir_wr_q ? |(wr_head & wr_cas_ok) : |(rd_head & rd_cas_ok);
    head_act   = dir_wr_q ? |(wr_head & wr_act_ok) : |(rd_head & rd_act_ok);
    head_pre   = dir_wr_q ? |(wr_head & wr_pre_ok) : |(rd_head & rd_pre_ok);
  end

  // Picks
  logic ref_pick;
  logic init_pick;
  logic cas_pick;

  assign ref_pick  = traffic_ok && ref_close_s2 && refab_ok_s2 && !recent_cas_act &&
                     !maint_ref_q && ref_recent_q == '0;
  assign init_pick = init_sched_hold && init_sched_cmd.valid && !maint_init_q;
  assign cas_pick  = traffic_ok && !ref_pick && head_cas && !cas_stop &&
                     !(!head_wr && dp_sched_tag_full);

  always_comb begin
    pick_d       = '0;
    cas_wr_d     = head_wr;
    cas_idx_d    = head_idx;
    cas_merge_d  = head_entry.merge;
    maint_init_d = 1'b0;
    maint_ref_d  = 1'b0;

    if (cas_pick) begin
      pick_d[PICK_CAS].valid      = 1'b1;
      pick_d[PICK_CAS].cmd        = head_wr ? CMD_WR : CMD_RD;
      pick_d[PICK_CAS].bg         = head_entry.req.bg;
      pick_d[PICK_CAS].ba         = head_entry.req.ba;
      pick_d[PICK_CAS].addr[10:4] = head_entry.req.col;
      pick_d[PICK_CAS].ap         = head_ap;
    end

    if (traffic_ok && !ref_pick && head_act) begin
      pick_d[PICK_ACT].valid = 1'b1;
      pick_d[PICK_ACT].cmd   = CMD_ACT;
      pick_d[PICK_ACT].bg    = head_entry.req.bg;
      pick_d[PICK_ACT].ba    = head_entry.req.ba;
      pick_d[PICK_ACT].addr  = head_entry.req.row;
    end

    if (traffic_ok && !ref_pick) begin
      if (head_pre) begin
        pick_d[PICK_PRE].valid = 1'b1;
        pick_d[PICK_PRE].cmd   = CMD_PRE;
        pick_d[PICK_PRE].bg    = head_entry.req.bg;
        pick_d[PICK_PRE].ba    = head_entry.req.ba;
      end else if (pre_bank_valid_s2 && !bank_mask[pre_bank_s2]) begin
        pick_d[PICK_PRE].valid = 1'b1;
        pick_d[PICK_PRE].cmd   = CMD_PRE;
        pick_d[PICK_PRE].bg    = pre_bank_s2[BankW-1:BaW];
        pick_d[PICK_PRE].ba    = pre_bank_s2[BaW-1:0];
      end
    end

    if (init_pick) begin
      pick_d[PICK_MAINT] = init_sched_cmd;
      maint_init_d       = 1'b1;
    end else if (ref_pick) begin
      pick_d[PICK_MAINT].valid = 1'b1;
      pick_d[PICK_MAINT].cmd   = CMD_REFAB;
      maint_ref_d              = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q       <= '0;
      pick_prev_q  <= '0;
      cas_wr_q     <= 1'b0;
      cas_idx_q    <= '0;
      cas_merge_q  <= 1'b0;
      maint_init_q <= 1'b0;
      maint_ref_q  <= 1'b0;
      ref_recent_q <= '0;
    end else begin
      pick_q       <= pick_d;
      pick_prev_q  <= pick_q;
      cas_wr_q     <= cas_wr_d;
      cas_idx_q    <= cas_idx_d;
      cas_merge_q  <= cas_merge_d;
      maint_init_q <= maint_init_d;
      maint_ref_q  <= maint_ref_d;
      ref_recent_q <= {ref_recent_q[0], maint_ref_q};
    end
  end

  // Hit cap: count CAS to the bank where the head waits for a PRE
  logic             head_miss_valid_d;
  logic [BankW-1:0] head_miss_bank_d;

  assign head_miss_valid_d = head_valid && head_pre;
  assign head_miss_bank_d  = {head_entry.req.bg, head_entry.req.ba};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_miss_valid_q <= 1'b0;
      head_miss_bank_q  <= '0;
      hit_count_q       <= '0;
    end else begin
      head_miss_valid_q <= head_miss_valid_d;
      head_miss_bank_q  <= head_miss_bank_d;
      if (!head_miss_valid_d || head_miss_bank_d != head_miss_bank_q) begin
        hit_count_q <= '0;
      end else if (cas_placed && {pack_issue_s3[PICK_CAS].bg, pack_issue_s3[PICK_CAS].ba} == head_miss_bank_q &&
                   hit_count_q != '1) begin
        hit_count_q <= hit_count_q + 1'b1;
      end
    end
  end

  // Picks to the packer. The tag FIFO and the command list can stop a pick
  // that is already registered, and the entry then simply stays queued.
  always_comb begin
    sched_pack_pick_s3 = pick_q;
    if (!traffic_ok) begin
      sched_pack_pick_s3[PICK_CAS].valid = 1'b0;
      sched_pack_pick_s3[PICK_ACT].valid = 1'b0;
      sched_pack_pick_s3[PICK_PRE].valid = 1'b0;
      if (maint_ref_q) sched_pack_pick_s3[PICK_MAINT].valid = 1'b0;
    end
    if (dp_sched_tag_full && !cas_wr_q) sched_pack_pick_s3[PICK_CAS].valid = 1'b0;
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
  assign unused = ^{cfg, ref_sched_req.same_bank, ref_sched_req.ba, mbuf_alloc_valid,
                    rq_cas_entry, wq_cas_entry, head_entry, cas_idx_q, NumPorts[0]};

endmodule
