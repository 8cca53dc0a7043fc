// Stage one of the scheduler: registered per-entry candidate vectors. We first
// fold the timing engine's bank state, refresh and RFM requests, hit caps, page
// timeouts and the picks already in stage three into a few per-bank vectors, so
// each entry looks up only one bit for its CAS and one for its ACT. PRE and the
// maintenance command are chosen per bank and never per entry.
module cmb_sched_elig
  import cmb_pkg::*;
#(
    parameter int unsigned Depth = 32
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,

    // Queue state
    input cmb_queue_entry_t [    Depth-1:0] rq_entry,
    input cmb_queue_entry_t [    Depth-1:0] wq_entry,
    input logic             [MergeBufs-1:0] mbuf_busy,
    input logic             [MergeBufs-1:0] dp_sched_mbuf_ready,
    input logic                             dir_wr,

    // Bank state, refresh and what stage three holds and placed
    input cmb_bank_ready_t                timing_sched_ready,
    input cmb_ref_req_t                   ref_sched_req,
    input cmb_slot_t       [NumPicks-1:0] pick_q,
    input cmb_issue_t      [NumPicks-1:0] pack_issue_s3,
    input logic                           cas_late_s3,

    // Entries free of dependency and buffer waits
    output logic [Depth-1:0] elig_rq_ready,
    output logic [Depth-1:0] elig_wq_ready,

    // Stage two inputs
    output logic      [   Depth-1:0] elig_rd_cas_s2,
    output logic      [   Depth-1:0] elig_wr_cas_s2,
    output logic      [   Depth-1:0] elig_rd_act_s2,
    output logic      [   Depth-1:0] elig_wr_act_s2,
    output logic      [NumBanks-1:0] elig_rd_pre_s2,
    output logic      [NumBanks-1:0] elig_wr_pre_s2,
    output logic                     elig_rd_avail_s2,
    output logic                     elig_wr_avail_s2,
    output logic      [NumBanks-1:0] elig_miss_wait_q,
    output cmb_slot_t                elig_maint_s2,
    output logic      [NumBanks-1:0] elig_maint_banks_s2
);

  // A page timer counts at most 29 prescaler ticks for any timeout
  localparam int unsigned IdleW = 5;
  localparam int unsigned PrescaleW = PageTimeoutW - 4;
  localparam int unsigned ShiftW = $clog2(PrescaleW + 1);

  typedef logic [NumBanks-1:0] bank_vec_t;

  function automatic bank_vec_t bank_onehot(logic [BgW-1:0] bg, logic [BaW-1:0] ba);
    bank_vec_t vec;
    vec = '0;
    vec[{bg, ba}] = 1'b1;
    return vec;
  endfunction

  function automatic bank_vec_t group_banks(logic [BgW-1:0] bg);
    bank_vec_t vec;
    vec = '0;
    for (int a = 0; a < (1 << BaW); a++) vec[{bg, BaW'(a)}] = 1'b1;
    return vec;
  endfunction

  function automatic bank_vec_t index_banks(logic all_banks, logic [BaW-1:0] ba);
    bank_vec_t vec;
    for (int b = 0; b < NumBanks; b++) vec[b] = all_banks || (BaW'(b) == ba);
    return vec;
  endfunction

  // ---------------------------------------------------------------------------
  // Ready entries
  // ---------------------------------------------------------------------------

  logic mbuf_free_any;

  assign mbuf_free_any = !(&mbuf_busy);

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      elig_rq_ready[e] = rq_entry[e].valid && !rq_entry[e].dep_valid &&
                         (!rq_entry[e].merge || mbuf_free_any);
      elig_wq_ready[e] = wq_entry[e].valid && !wq_entry[e].dep_valid &&
                         (!wq_entry[e].partial ||
                          (wq_entry[e].mbuf_valid && dp_sched_mbuf_ready[wq_entry[e].mbuf]));
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank summaries of ready entries
  // ---------------------------------------------------------------------------

  bank_vec_t [Depth-1:0] rq_bank;
  bank_vec_t [Depth-1:0] wq_bank;
  bank_vec_t             rd_hit_any;
  bank_vec_t             wr_hit_any;
  bank_vec_t             rd_miss_any;
  bank_vec_t             wr_miss_any;
  bank_vec_t             rd_early_hit;
  bank_vec_t             wr_early_hit;
  bank_vec_t             hit_any;
  bank_vec_t             miss_any;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      rq_bank[e] = bank_onehot(rq_entry[e].bg, rq_entry[e].ba);
      wq_bank[e] = bank_onehot(wq_entry[e].bg, wq_entry[e].ba);
    end
    for (int b = 0; b < NumBanks; b++) begin
      rd_hit_any[b]   = 1'b0;
      wr_hit_any[b]   = 1'b0;
      rd_miss_any[b]  = 1'b0;
      wr_miss_any[b]  = 1'b0;
      rd_early_hit[b] = 1'b0;
      wr_early_hit[b] = 1'b0;
      for (int e = 0; e < Depth; e++) begin
        rd_hit_any[b] |= rq_bank[e][b] && elig_rq_ready[e] && rq_entry[e].row_hit;
        wr_hit_any[b] |= wq_bank[e][b] && elig_wq_ready[e] && wq_entry[e].row_hit;
        rd_early_hit[b] |= rq_bank[e][b] && elig_rq_ready[e] && rq_entry[e].row_hit &&
                           !rq_entry[e].late;
        wr_early_hit[b] |= wq_bank[e][b] && elig_wq_ready[e] && wq_entry[e].row_hit &&
                           !wq_entry[e].late;
        rd_miss_any[b] |= rq_bank[e][b] && elig_rq_ready[e] && !rq_entry[e].row_hit;
        wr_miss_any[b] |= wq_bank[e][b] && elig_wq_ready[e] && !wq_entry[e].row_hit;
      end
    end
    hit_any  = rd_hit_any | wr_hit_any;
    miss_any = rd_miss_any | wr_miss_any;
  end

  // ---------------------------------------------------------------------------
  // Refresh and refresh management
  // ---------------------------------------------------------------------------

  bank_vec_t open;
  bank_vec_t ref_banks;
  bank_vec_t rfm_banks;
  bank_vec_t ref_stop;
  bank_vec_t rfm_stop;
  bank_vec_t maint_close;
  bank_vec_t no_hits;
  logic      ref_urgent;
  logic      ref_idle;
  logic      ref_active;
  logic      ref_go;
  logic      rfm_go;

  assign open = timing_sched_ready.open;
  assign ref_banks = index_banks(!ref_sched_req.same_bank, ref_sched_req.ba);
  assign rfm_banks = index_banks(!ref_sched_req.rfm_same_bank, ref_sched_req.rfm_ba);

  // A refresh below its limit waits for its banks to have no ready request,
  // and for any requested RFM. The RFM stops new ACTs to its banks, so their
  // queued misses would keep such a refresh waiting, and it must not hold the
  // RFM back in turn.
  assign ref_urgent = ref_sched_req.pending && ref_sched_req.urgent;
  assign ref_idle = ((hit_any | miss_any) & ref_banks) == '0;
  assign ref_active = ref_urgent || (ref_sched_req.pending && ref_idle &&
                                     !ref_sched_req.rfm_pending);
  assign ref_stop = ref_urgent ? ref_banks : '0;
  assign rfm_stop = ref_sched_req.rfm_pending ? rfm_banks : '0;
  assign maint_close = (ref_active ? ref_banks : '0) | rfm_stop;
  assign no_hits = ref_stop | rfm_stop;

  // Only an urgent refresh holds back an RFM on a common bank
  assign ref_go = ref_active && (open & ref_banks) == '0 &&
                  (ref_sched_req.same_bank ? timing_sched_ready.refsb_ok[ref_sched_req.ba] :
                                             timing_sched_ready.refab_ok);
  assign rfm_go = ref_sched_req.rfm_pending && (open & rfm_banks) == '0 &&
                  (ref_sched_req.rfm_same_bank ? timing_sched_ready.refsb_ok[ref_sched_req.rfm_ba] :
                                                 timing_sched_ready.refab_ok) &&
                  !(ref_urgent && (ref_banks & rfm_banks) != '0);

  cmb_slot_t maint_d;
  bank_vec_t maint_banks_d;

  // Urgent refresh, then RFM, then a refresh below its limit
  always_comb begin
    maint_d       = '0;
    maint_banks_d = '0;
    if (ref_go && (ref_urgent || !rfm_go)) begin
      maint_d.valid = 1'b1;
      maint_d.cmd   = ref_sched_req.same_bank ? CMD_REFSB : CMD_REFAB;
      maint_d.ba    = ref_sched_req.same_bank ? ref_sched_req.ba : '0;
      maint_banks_d = ref_banks;
    end else if (rfm_go) begin
      maint_d.valid = 1'b1;
      maint_d.cmd   = ref_sched_req.rfm_same_bank ? CMD_RFMSB : CMD_RFMAB;
      maint_d.ba    = ref_sched_req.rfm_same_bank ? ref_sched_req.rfm_ba : '0;
      maint_banks_d = rfm_banks;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit cap and page timeout
  // ---------------------------------------------------------------------------

  bank_vec_t                    miss_wait;
  bank_vec_t                    capped;
  bank_vec_t                    timeout;
  bank_vec_t                    cas_placed;
  bank_vec_t                    act_placed;
  bank_vec_t                    page_placed;
  logic      [        CapW-1:0] hit_count_q    [NumBanks];
  logic      [       IdleW-1:0] idle_q         [NumBanks];
  logic      [PageTimeoutW-1:0] page_value;
  logic      [PageTimeoutW-4:0] page_eighth;
  logic      [PageTimeoutW-1:0] idle_base;
  logic      [      ShiftW-1:0] tick_shift;
  logic      [PageTimeoutW-1:0] page_value_q;
  logic      [PageTimeoutW-1:0] idle_base_q;
  logic      [      ShiftW-1:0] tick_shift_q;
  logic                         page_enable_s1;
  logic                         page_change_s1;
  logic      [       IdleW-1:0] idle_limit_q;
  logic      [   PrescaleW-1:0] tick_mask_q;
  logic                         page_enable_q;
  logic                         page_restart_q;
  logic      [   PrescaleW-1:0] prescale_q;
  logic                         tick_q;

  assign miss_wait = miss_any & open;

  always_comb begin
    cas_placed = '0;
    act_placed = '0;
    if (pack_issue_s3[PICK_CAS].valid) begin
      cas_placed = bank_onehot(pack_issue_s3[PICK_CAS].bg, pack_issue_s3[PICK_CAS].ba);
    end
    if (pack_issue_s3[PICK_ACT].valid) begin
      act_placed = bank_onehot(pack_issue_s3[PICK_ACT].bg, pack_issue_s3[PICK_ACT].ba);
    end
  end

  // The command list places its ACT, RD and WR through the maintenance pick.
  // They restart the page timer like our own, so a bank the list uses does not
  // time out under it.
  always_comb begin
    logic maint_row_cmd;
    maint_row_cmd = pack_issue_s3[PICK_MAINT].cmd inside {CMD_ACT, CMD_RD, CMD_WR};
    page_placed   = cas_placed | act_placed;
    if (pack_issue_s3[PICK_MAINT].valid && maint_row_cmd) begin
      page_placed |= bank_onehot(pack_issue_s3[PICK_MAINT].bg, pack_issue_s3[PICK_MAINT].ba);
    end
  end

  // Hits that arrived after a miss and were served while it waits. Hits older
  // than the miss are served first and never capped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) hit_count_q[b] <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (!miss_wait[b] || act_placed[b]) hit_count_q[b] <= '0;
        else if (cas_placed[b] && cas_late_s3 && hit_count_q[b] != '1) begin
          hit_count_q[b] <= hit_count_q[b] + 1'b1;
        end
      end
    end
  end

  // A bank's page timer is loaded with k at every ACT, RD and WR placed to it
  // and counts down one per tick of a shared prescaler of p = 2^s cycles. Its
  // PRE then reaches phy_slot (k-1)p + 4 to kp + 3 cycles after its last
  // command, three of them in this pipeline.
  // With v the timeout (at least 8) and q = v/8, we take the largest p with
  // 2p <= q + 2 and k = ((v - q - 5) >> s) + 2, which keeps that span within
  // v - q and v for every v. Both are computed over two stages from the
  // register. A new value reloads every timer, so none runs out on a stale
  // count.
  assign page_value = cfg.page_timeout[PageTimeoutW-1:3] == '0 ? PageTimeoutW'(8) :
                      cfg.page_timeout;
  assign page_eighth = page_value[PageTimeoutW-1:3];
  assign idle_base = page_value - PageTimeoutW'(page_eighth) - PageTimeoutW'(5);

  always_comb begin
    logic [PageTimeoutW-3:0] eighth_plus;
    eighth_plus = (PageTimeoutW - 2)'(page_eighth) + (PageTimeoutW - 2)'(2);
    tick_shift  = '0;
    for (int i = 2; i < PageTimeoutW - 2; i++) begin
      if (eighth_plus[i]) tick_shift = ShiftW'(i - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_value_q   <= '0;
      idle_base_q    <= '0;
      tick_shift_q   <= '0;
      page_enable_s1 <= 1'b0;
      page_change_s1 <= 1'b0;
    end else begin
      page_value_q   <= cfg.page_timeout;
      idle_base_q    <= idle_base;
      tick_shift_q   <= tick_shift;
      page_enable_s1 <= cfg.page_timeout != '0;
      page_change_s1 <= cfg.page_timeout != page_value_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_limit_q   <= '0;
      tick_mask_q    <= '0;
      page_enable_q  <= 1'b0;
      page_restart_q <= 1'b0;
    end else begin
      idle_limit_q   <= IdleW'(idle_base_q >> tick_shift_q) + IdleW'(2);
      tick_mask_q    <= ~({PrescaleW{1'b1}} << tick_shift_q);
      page_enable_q  <= page_enable_s1;
      page_restart_q <= page_change_s1;
    end
  end

  // Prescaler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
      tick_q     <= 1'b0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      tick_q     <= &(prescale_q | ~tick_mask_q);
    end
  end

  // Page timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) idle_q[b] <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (page_restart_q || !open[b] || hit_any[b] || page_placed[b]) begin
          idle_q[b] <= idle_limit_q;
        end else if (tick_q && idle_q[b] != '0) begin
          idle_q[b] <= idle_q[b] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      capped[b]  = miss_wait[b] && hit_count_q[b] >= cfg.hit_cap;
      timeout[b] = page_enable_q && !page_restart_q && idle_q[b] == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank command conditions
  // ---------------------------------------------------------------------------

  // Picks now in stage three, which the timing state does not show yet
  bank_vec_t pick_banks;
  bank_vec_t cas_group;
  bank_vec_t act_group;

  always_comb begin
    pick_banks = '0;
    cas_group  = '0;
    act_group  = '0;
    for (int p = 0; p <= int'(PICK_PRE); p++) begin
      if (pick_q[p].valid) pick_banks |= bank_onehot(pick_q[p].bg, pick_q[p].ba);
    end
    if (pick_q[PICK_CAS].valid) cas_group = group_banks(pick_q[PICK_CAS].bg);
    if (pick_q[PICK_ACT].valid) act_group = group_banks(pick_q[PICK_ACT].bg);
  end

  bank_vec_t rd_cas_bank;
  bank_vec_t wr_cas_bank;
  bank_vec_t rd_cas_late_bank;
  bank_vec_t wr_cas_late_bank;
  bank_vec_t act_bank;
  bank_vec_t maint_pre;
  bank_vec_t pre_bank;
  bank_vec_t rd_pre_bank;
  bank_vec_t wr_pre_bank;
  bank_vec_t rd_act_bank;
  bank_vec_t wr_act_bank;

  assign rd_cas_bank = timing_sched_ready.rd_ok & ~no_hits & ~pick_banks & ~cas_group;
  assign wr_cas_bank = timing_sched_ready.wr_ok & ~no_hits & ~pick_banks & ~cas_group;
  assign rd_cas_late_bank = rd_cas_bank & ~capped;
  assign wr_cas_late_bank = wr_cas_bank & ~capped;
  assign act_bank = timing_sched_ready.act_ok & ~open & ~ref_sched_req.act_block & ~maint_close &
                    ~pick_banks & ~act_group;
  assign maint_pre = open & timing_sched_ready.pre_ok & maint_close;
  assign pre_bank = maint_pre | (open & timing_sched_ready.pre_ok & timeout & ~hit_any);

  // The other direction may open banks that the current one does not want
  assign rd_act_bank = act_bank & (dir_wr ? ~wr_miss_any : '1);
  assign wr_act_bank = act_bank & (dir_wr ? '1 : ~rd_miss_any);

  // A miss of the current direction closes its bank once the hits of that
  // direction are served, or once its cap is reached and only later hits are
  // left. Hits of the other direction do not hold the bank against it, because
  // that direction may not turn while this one still has ready work. A miss of
  // the other direction closes the bank only when no hit of either direction is
  // left, so two of its requests to one bank do not take turns opening it. The
  // banks that a refresh or RFM waits for are closed ahead of every other bank,
  // one PRE a cycle, which keeps the wait for maintenance within its bound.
  assign rd_pre_bank = (maint_pre != '0) ? maint_pre :
      pre_bank | (open & timing_sched_ready.pre_ok &
                  ((rd_miss_any & ~rd_hit_any) | (miss_any & ~hit_any) |
                   (capped & ~rd_early_hit)));
  assign wr_pre_bank = (maint_pre != '0) ? maint_pre :
      pre_bank | (open & timing_sched_ready.pre_ok &
                  ((wr_miss_any & ~wr_hit_any) | (miss_any & ~hit_any) |
                   (capped & ~wr_early_hit)));

  // ---------------------------------------------------------------------------
  // Entry candidates
  // ---------------------------------------------------------------------------

  logic [Depth-1:0] rd_cas_d;
  logic [Depth-1:0] wr_cas_d;
  logic [Depth-1:0] rd_act_d;
  logic [Depth-1:0] wr_act_d;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      logic [BankW-1:0] rbank;
      logic [BankW-1:0] wbank;
      rbank = {rq_entry[e].bg, rq_entry[e].ba};
      wbank = {wq_entry[e].bg, wq_entry[e].ba};
      rd_cas_d[e] = elig_rq_ready[e] && rq_entry[e].row_hit &&
                    (rq_entry[e].late ? rd_cas_late_bank[rbank] : rd_cas_bank[rbank]);
      wr_cas_d[e] = elig_wq_ready[e] && wq_entry[e].row_hit &&
                    (wq_entry[e].late ? wr_cas_late_bank[wbank] : wr_cas_bank[wbank]);
      rd_act_d[e] = elig_rq_ready[e] && !rq_entry[e].row_hit && rd_act_bank[rbank];
      wr_act_d[e] = elig_wq_ready[e] && !wq_entry[e].row_hit && wr_act_bank[wbank];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_rd_cas_s2      <= '0;
      elig_wr_cas_s2      <= '0;
      elig_rd_act_s2      <= '0;
      elig_wr_act_s2      <= '0;
      elig_rd_pre_s2      <= '0;
      elig_wr_pre_s2      <= '0;
      elig_rd_avail_s2    <= 1'b0;
      elig_wr_avail_s2    <= 1'b0;
      elig_maint_s2       <= '0;
      elig_maint_banks_s2 <= '0;
      elig_miss_wait_q    <= '0;
    end else begin
      elig_rd_cas_s2      <= rd_cas_d;
      elig_wr_cas_s2      <= wr_cas_d;
      elig_rd_act_s2      <= rd_act_d;
      elig_wr_act_s2      <= wr_act_d;
      elig_rd_pre_s2      <= rd_pre_bank;
      elig_wr_pre_s2      <= wr_pre_bank;
      elig_rd_avail_s2    <= |elig_rq_ready;
      elig_wr_avail_s2    <= |elig_wq_ready;
      elig_maint_s2       <= maint_d;
      elig_maint_banks_s2 <= maint_banks_d;
      elig_miss_wait_q    <= miss_wait;
    end
  end

  // Fields read elsewhere
  logic unused;
  assign unused = ^{cfg, pack_issue_s3};

endmodule
