// Refresh and row-hammer manager of one subchannel. An interval counter adds one
// unit of debt at each expiry, and a REFab or a whole same-bank round of four
// REFsb pays one back. Each bank keeps a rolling activation count from the
// placed commands, requests an RFM at one threshold and blocks ACTs at a second.
// One shared unit updates one count a cycle and stores its threshold flags.
module cmb_refresh_rh
  import cmb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Only the refresh and row-hammer fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmb_cfg_t                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        init_ref_hold,
    input  logic                        init_ref_freeze,
    input  logic                        init_ref_dram_reset_n,
    input  cmb_issue_t   [NumPicks-1:0] pack_issue_s3,
    output cmb_ref_req_t                ref_sched_req,
    output logic         [RefDebtW-1:0] ref_regs_debt,

    // Power sequencer
    output logic ref_init_due,
    output logic ref_init_sr_ok
);

  // Signed debt, negative after pull-in
  localparam int unsigned DebtW = RefDebtW + 1;
  localparam int unsigned NumIdx = 1 << BaW;

  typedef logic signed [DebtW-1:0] debt_t;
  typedef logic [RhCountW-1:0] count_t;

  localparam debt_t DebtMax = debt_t'((1 << RefDebtW) - 1);
  localparam count_t CountMax = '1;

  // ---------------------------------------------------------------------------
  // Placed commands
  // ---------------------------------------------------------------------------

  // Refreshes, RFMs and power commands only come on the maintenance pick, and
  // an ACT on the ACT pick or, from the command list, on the maintenance pick.
  // The pick fields are ready early, while the placed bits come at the end of
  // the packer, so the decode below uses the fields alone and every update
  // takes the placed bit in its last gate.
  cmb_cmd_e           maint_cmd;
  logic     [BgW-1:0] maint_bg;
  logic     [BaW-1:0] maint_ba;
  logic               maint_placed;
  logic               pick_refab;
  logic               pick_refsb;
  logic               pick_rfm;
  logic               pick_sre;
  logic               pick_srx;
  logic               pick_maint_act;

  assign maint_cmd      = pack_issue_s3[PICK_MAINT].cmd;
  assign maint_bg       = pack_issue_s3[PICK_MAINT].bg;
  assign maint_ba       = pack_issue_s3[PICK_MAINT].ba;
  assign maint_placed   = pack_issue_s3[PICK_MAINT].valid;
  assign pick_refab     = (maint_cmd == CMD_REFAB);
  assign pick_refsb     = (maint_cmd == CMD_REFSB);
  assign pick_rfm       = (maint_cmd == CMD_RFMAB) || (maint_cmd == CMD_RFMSB);
  assign pick_sre       = (maint_cmd == CMD_SRE);
  assign pick_srx       = (maint_cmd == CMD_SRX);
  assign pick_maint_act = (maint_cmd == CMD_ACT);

  logic             refab_issued;
  logic             refsb_issued;
  logic [  BaW-1:0] refsb_ba;
  logic             act_issued;
  logic [BankW-1:0] act_bank;
  logic             rfm_issued;
  logic             maint_all_bank;

  assign refab_issued = maint_placed && pick_refab;
  assign refsb_issued = maint_placed && pick_refsb;
  assign refsb_ba = maint_ba;
  assign rfm_issued = maint_placed && pick_rfm;
  assign maint_all_bank = (maint_cmd == CMD_REFAB) || (maint_cmd == CMD_RFMAB);

  assign act_issued = (pack_issue_s3[PICK_ACT].valid && (pack_issue_s3[PICK_ACT].cmd == CMD_ACT)) ||
      (maint_placed && pick_maint_act);
  assign act_bank = pick_maint_act ? {maint_bg, maint_ba} :
      {pack_issue_s3[PICK_ACT].bg, pack_issue_s3[PICK_ACT].ba};

  // ---------------------------------------------------------------------------
  // Refresh interval and debt
  // ---------------------------------------------------------------------------

  // Self-refresh freeze
  // The device keeps its own refresh count in self-refresh, so the interval and
  // the debt stand still between SRE and SRX, and through tXS after it.
  logic self_refresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) self_refresh_q <= 1'b0;
    else if (pick_sre || pick_srx) self_refresh_q <= maint_placed ? pick_sre : self_refresh_q;
  end

  // Interval counter
  // The SRE cycle itself is frozen too, so no expiry slips in behind the
  // entry check. Only that freeze waits for the placed bit.
  logic [RefIntervalW-1:0] interval_left_q;
  logic                    interval_run;
  logic                    interval_run_expired;
  logic                    sre_stop;
  logic                    interval_en;
  logic                    interval_expired;

  assign interval_run = cfg.ref_enable && !self_refresh_q && !init_ref_freeze;
  assign interval_run_expired = interval_run && (interval_left_q == RefIntervalW'(1));
  assign sre_stop = maint_placed && pick_sre;
  assign interval_en = interval_run && !sre_stop;
  assign interval_expired = interval_run_expired && !sre_stop;

  // A zero count after reset or a disable loads the interval without an expiry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) interval_left_q <= '0;
    else if (!cfg.ref_enable) interval_left_q <= '0;
    else if (interval_en) begin
      if (interval_run_expired || (interval_left_q == '0)) interval_left_q <= cfg.ref_interval;
      else interval_left_q <= interval_left_q - RefIntervalW'(1);
    end
  end

  // Same-bank round
  // The round completes when the last of the four indices gets its REFsb. A
  // REFab refreshes every bank, so it also ends a partly done round.
  logic [NumIdx-1:0] round_done_q;
  logic [NumIdx-1:0] round_done_set;
  logic [NumIdx-1:0] round_done_placed;
  logic              pick_round_complete;
  logic              round_partial;
  logic [   BaW-1:0] round_next;

  always_comb begin
    round_done_set = round_done_q;
    round_done_set[maint_ba] = 1'b1;
  end

  assign pick_round_complete = pick_refsb && (&round_done_set);
  assign round_partial = |round_done_q;
  assign round_done_placed = (pick_refab || pick_round_complete) ? '0 : round_done_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) round_done_q <= '0;
    else if (pick_refab || pick_refsb)
      round_done_q <= maint_placed ? round_done_placed : round_done_q;
  end

  // Lowest index not done yet
  always_comb begin
    round_next = '0;
    for (int i = NumIdx - 1; i >= 0; i--) begin
      if (!round_done_q[i]) round_next = BaW'(i);
    end
  end

  // Debt
  // A refresh beyond the pull-in floor is not credited, so the list's recovery
  // refreshes never let the controller fall further behind the device. Both
  // outcomes of the maintenance pick are worked out ahead, and its placed bit
  // picks one at the flop.
  logic  pick_paid;
  logic  ref_paid;
  debt_t debt_q;
  debt_t debt_up;
  debt_t debt_down;
  debt_t debt_idle;
  debt_t debt_placed;
  debt_t debt_floor;
  debt_t debt_limit;

  logic  credit_drop;

  assign pick_paid   = pick_refab || pick_round_complete;
  assign ref_paid    = maint_placed && pick_paid;
  assign debt_floor  = cfg.ref_enable ? -debt_t'({1'b0, cfg.ref_pullin}) : '0;
  assign debt_limit  = debt_t'({1'b0, cfg.ref_postpone});
  assign credit_drop = !cfg.ref_enable && (debt_q < debt_t'(0));
  assign debt_up     = (debt_q != DebtMax) ? debt_q + debt_t'(1) : debt_q;
  assign debt_down   = (debt_q > debt_floor) ? debt_q - debt_t'(1) : debt_q;

  // Refresh off
  // Credit from pulled-in refreshes is dropped when refresh is turned off, so
  // the count starts again from zero at the next enable whatever PULLIN says
  // then. Owed refreshes are kept.
  always_comb begin
    debt_idle = debt_q;
    if (credit_drop) debt_idle = '0;
    else if (interval_run_expired) debt_idle = debt_up;

    debt_placed = debt_q;
    if (credit_drop) debt_placed = '0;
    else if (pick_sre) debt_placed = debt_q;
    else if (interval_run_expired && !pick_paid) debt_placed = debt_up;
    else if (pick_paid && !interval_run_expired) debt_placed = debt_down;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) debt_q <= '0;
    else if (interval_run_expired || pick_paid || credit_drop) begin
      debt_q <= maint_placed ? debt_placed : debt_idle;
    end
  end

  // ---------------------------------------------------------------------------
  // Activation counts
  // ---------------------------------------------------------------------------

  // Placed commands, registered
  // The counts are updated one cycle after placement to keep the update off
  // the packer's path. A bank is blocked in the cycle its ACT is counted, which
  // no legal ACT sequence notices because tRC is far longer.
  typedef struct packed {
    logic             act;
    logic [BankW-1:0] act_bank;
    logic             ref_cmd;
    logic             rfm_cmd;
    logic             all_bank;
    logic [BaW-1:0]   ba;
  } issue_reg_t;

  issue_reg_t issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_q <= '0;
    else begin
      issue_q.act      <= act_issued;
      issue_q.act_bank <= act_bank;
      issue_q.ref_cmd  <= refab_issued || refsb_issued;
      issue_q.rfm_cmd  <= rfm_issued;
      issue_q.all_bank <= maint_all_bank;
      issue_q.ba       <= maint_ba;
    end
  end

  // Count updates
  // One update unit, with one adder and the two threshold compares, rewrites
  // one count a cycle. The cycle's ACT takes it first. In other cycles it walks
  // the banks of each REF or RFM one bank group at a time, so a same-bank
  // command takes eight free cycles and an all-bank one 32, well inside tRFC.
  // The stored flags always describe the stored count. Every bank of an index
  // with a walk owed is blocked, so no ACT is counted ahead of an owed
  // decrement, and its flags take no part in RFM decisions until the walk is
  // done.
  typedef enum logic [1:0] {
    OWE_REF  = 2'd0,
    OWE_RFM  = 2'd1,
    OWE_EVAL = 2'd2
  } owe_e;

  localparam int unsigned NumOwe = 3;
  localparam int unsigned NumGroups = NumBanks / NumIdx;

  logic                  maint_valid;
  logic   [NumBanks-1:0] act_hit;

  count_t [NumBanks-1:0] count_q;
  logic   [NumBanks-1:0] block_q;
  logic   [NumBanks-1:0] rfm_q;

  assign maint_valid = issue_q.ref_cmd || issue_q.rfm_cmd;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      act_hit[b] = issue_q.act && (issue_q.act_bank == BankW'(b));
    end
  end

  // Threshold change
  // Firmware changes a threshold only while traffic is off. Every flag is then
  // compared again by a walk over all banks with nothing to subtract, and reset
  // starts the same walk.
  typedef struct packed {
    count_t block;
    count_t rfm;
  } thresh_t;

  thresh_t thresh_q;
  logic    thresh_changed;

  assign thresh_changed = (thresh_q != {cfg.rh_block_thresh, cfg.rh_rfm_thresh});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) thresh_q <= '0;
    else if (thresh_changed) thresh_q <= {cfg.rh_block_thresh, cfg.rh_rfm_thresh};
  end

  // Owed walks, one per bank index and kind
  logic [NumOwe-1:0][NumIdx-1:0] owe_q;
  logic [NumOwe-1:0][NumIdx-1:0] owe_now;

  always_comb begin
    owe_now = owe_q;
    for (int i = 0; i < NumIdx; i++) begin
      if (maint_valid && (issue_q.all_bank || (issue_q.ba == BaW'(i)))) begin
        if (issue_q.ref_cmd) owe_now[OWE_REF][i] = 1'b1;
        else owe_now[OWE_RFM][i] = 1'b1;
      end
      if (thresh_changed) owe_now[OWE_EVAL][i] = 1'b1;
    end
  end

  // Walk
  logic           walk_q;
  logic [BaW-1:0] walk_ba_q;
  owe_e           walk_kind_q;
  logic [BgW-1:0] walk_bg_q;

  logic           start;
  logic [BaW-1:0] start_ba;
  owe_e           start_kind;
  logic           step;
  logic [BaW-1:0] step_ba;
  owe_e           step_kind;
  logic [BgW-1:0] step_bg;

  // Refreshes first, then RFMs, then compares, each lowest index first
  always_comb begin
    start_ba   = '0;
    start_kind = OWE_REF;
    for (int k = NumOwe - 1; k >= 0; k--) begin
      for (int i = NumIdx - 1; i >= 0; i--) begin
        if (owe_now[k][i]) begin
          start_ba   = BaW'(i);
          start_kind = owe_e'(k);
        end
      end
    end
  end

  assign start     = !walk_q && (owe_now != '0) && !issue_q.act;
  assign step      = (walk_q || start) && !issue_q.act;
  assign step_ba   = walk_q ? walk_ba_q : start_ba;
  assign step_kind = walk_q ? walk_kind_q : start_kind;
  assign step_bg   = walk_q ? walk_bg_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_q           <= '0;
      owe_q[OWE_EVAL] <= '1;
      walk_q          <= 1'b0;
      walk_ba_q       <= '0;
      walk_kind_q     <= OWE_REF;
      walk_bg_q       <= '0;
    end else begin
      owe_q <= owe_now;
      if (start) owe_q[start_kind][start_ba] <= 1'b0;

      if (step) begin
        walk_q      <= (step_bg != '1);
        walk_ba_q   <= step_ba;
        walk_kind_q <= step_kind;
        walk_bg_q   <= step_bg + 1'b1;
      end
    end
  end

  // Bank indices with a walk owed or under way, whose banks are blocked
  logic [NumIdx-1:0] idx_owed;

  always_comb begin
    for (int i = 0; i < NumIdx; i++) begin
      idx_owed[i] = owe_now[OWE_REF][i] || owe_now[OWE_RFM][i] || owe_now[OWE_EVAL][i] ||
          (walk_q && (walk_ba_q == BaW'(i)));
    end
  end

  // Restart after a controller reset
  // The DRAM keeps its own counts through rst_n, and before the reset none of
  // them passed the blocking threshold then in force. So while dram_reset_n
  // has stayed high since reset, the reset walk seeds every count with the top
  // value, and until the first ACT a compare walk lowers counts above a
  // nonzero blocking threshold to it, which firmware sets no lower than before.
  logic block_on;
  logic settling;
  logic seed_q;
  logic clamp_q;
  logic seed_step;
  logic clamp_step;

  assign block_on = (cfg.rh_block_thresh != '0);
  assign settling = walk_q || (owe_now != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q  <= 1'b1;
      clamp_q <= 1'b1;
    end else begin
      if (!init_ref_dram_reset_n || !settling) seed_q <= 1'b0;
      if (issue_q.act) clamp_q <= 1'b0;
    end
  end

  assign seed_step  = seed_q && init_ref_dram_reset_n && (step_kind == OWE_EVAL) && !issue_q.act;
  assign clamp_step = clamp_q && block_on && (step_kind == OWE_EVAL) && !issue_q.act;

  // Update unit
  localparam int unsigned SumW = RhCountW + 1;

  typedef logic [SumW-1:0] sum_t;

  logic   [BankW-1:0] walk_bank;
  logic   [BankW-1:0] unit_bank;
  count_t             unit_base;
  count_t             unit_dec;
  sum_t               unit_sum;
  count_t             unit_raw;
  logic               unit_raw_block;
  logic               unit_clamped;
  count_t             unit_count;
  logic               unit_block_flag;
  logic               unit_rfm_flag;
  logic               block_over_rfm;

  assign walk_bank = {step_bg, step_ba};
  assign unit_bank = issue_q.act ? issue_q.act_bank : walk_bank;
  assign unit_base = seed_step ? CountMax : count_q[unit_bank];

  always_comb begin
    unit_dec = '0;
    if (!issue_q.act) begin
      unique case (step_kind)
        OWE_REF: unit_dec = cfg.rh_ref_dec;
        OWE_RFM: unit_dec = cfg.rh_rfm_dec;
        default: unit_dec = '0;
      endcase
    end
  end

  // A full count takes no more ACTs, and a decrement stops at zero
  assign unit_sum = {1'b0, unit_base} + (issue_q.act ? sum_t'(1) : -sum_t'(unit_dec));
  assign unit_raw = unit_sum[SumW-1] ? (issue_q.act ? CountMax : '0) : unit_sum[RhCountW-1:0];
  assign unit_raw_block = (unit_raw >= cfg.rh_block_thresh);

  // A clamped count sits exactly at the blocking threshold
  assign block_over_rfm = (cfg.rh_block_thresh >= cfg.rh_rfm_thresh);
  assign unit_clamped = clamp_step && unit_raw_block;
  assign unit_count = unit_clamped ? cfg.rh_block_thresh : unit_raw;
  assign unit_block_flag = unit_raw_block;
  assign unit_rfm_flag = unit_clamped ? block_over_rfm : (unit_raw >= cfg.rh_rfm_thresh);

  // Counts and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      block_q <= '0;
      rfm_q   <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if ((issue_q.act || step) && (unit_bank == BankW'(b))) begin
          count_q[b] <= unit_count;
          block_q[b] <= unit_block_flag;
          rfm_q[b]   <= unit_rfm_flag;
        end
      end
    end
  end

  // Rows opened by the ACT that took a count to RFM_THRESH
  // The RFM request would stop the hits of such a row before its first CAS, so
  // with a small RFM_DEC the next ACT would cross again and nothing would ever
  // be read. The bank asks for its RFM only once the row has had a RD or WR or
  // is closed. No ACT can reach an open bank, so its count stays put meanwhile.
  logic [NumBanks-1:0] used_banks;
  logic [NumBanks-1:0] used_q;
  logic [NumBanks-1:0] fresh_q;

  // The ACT pick carries only ACTs
  always_comb begin
    used_banks = '0;
    for (int p = 0; p < NumPicks; p++) begin
      if (p == int'(PICK_ACT)) continue;
      for (int b = 0; b < NumBanks; b++) begin
        logic covered;
        unique case (pack_issue_s3[p].cmd)
          CMD_RD, CMD_WR, CMD_PRE:
          covered = ({pack_issue_s3[p].bg, pack_issue_s3[p].ba} == BankW'(b));
          CMD_PRESB: covered = (pack_issue_s3[p].ba == BaW'(b % NumIdx));
          CMD_PREA: covered = 1'b1;
          default: covered = 1'b0;
        endcase
        if (covered && pack_issue_s3[p].valid) used_banks[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q  <= '0;
      fresh_q <= '0;
    end else begin
      used_q <= used_banks;
      for (int b = 0; b < NumBanks; b++) begin
        if (act_hit[b]) fresh_q[b] <= unit_rfm_flag && !rfm_q[b];
        else if (used_q[b]) fresh_q[b] <= 1'b0;
      end
    end
  end

  // Thresholds
  // While any walk is owed no RFM is requested, and a bank still owed one
  // counts as not reaching its threshold.
  logic                rfm_on;
  logic [NumBanks-1:0] rfm_reach;
  logic [NumBanks-1:0] rfm_want;

  assign rfm_on    = (cfg.rh_rfm_thresh != '0);
  assign rfm_reach = {NumBanks{rfm_on}} & rfm_q & ~{NumGroups{idx_owed}};
  assign rfm_want  = rfm_reach & ~fresh_q;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // Banks at the threshold and banks wanting an RFM, by bank index
  logic [NumIdx-1:0] idx_reach;
  logic [NumIdx-1:0] idx_want;

  always_comb begin
    idx_reach = '0;
    idx_want  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (rfm_reach[b]) idx_reach[b%NumIdx] = 1'b1;
      if (rfm_want[b]) idx_want[b%NumIdx] = 1'b1;
    end
  end

  // Refresh before RFM
  // An owed refresh whose banks include one at the RFM threshold goes first and is
  // urgent at once, because the RFM would stop that bank's queued requests and
  // a refresh that is not urgent waits for them. The RFM is re-evaluated on the
  // lowered count once the walk has passed the bank.
  logic              owed;
  logic              pull_in;
  logic              ref_same_bank;
  logic              ref_first;
  logic [NumIdx-1:0] idx_held;
  logic [NumIdx-1:0] idx_ready;
  logic [   BaW-1:0] rfm_lowest;
  logic [   BaW-1:0] rfm_ba;
  logic              rfm_named_q;
  logic [   BaW-1:0] rfm_named_ba_q;
  logic              rfm_keep;

  assign owed          = (debt_q > debt_t'(0));
  assign pull_in       = cfg.ref_enable && (debt_q > debt_floor);
  assign ref_same_bank = cfg.ref_same_bank;

  always_comb begin
    idx_held = '0;
    if (owed) begin
      if (ref_same_bank) idx_held[round_next] = idx_reach[round_next];
      else idx_held = idx_reach;
    end
    ref_first  = |idx_held;
    idx_ready  = idx_want & ~idx_held;

    rfm_lowest = '0;
    for (int i = NumIdx - 1; i >= 0; i--) begin
      if (idx_ready[i]) rfm_lowest = BaW'(i);
    end
  end

  // RFMSB index
  // The named index stays named while the request is low for another index's
  // walk or a hold, so a lower index reaching the threshold never takes the
  // stop off its banks. A covering REF or RFM ends the name from issue_q, a
  // cycle after placement, while its own walk already keeps the request low.
  logic rfm_name_cover;
  logic rfm_name_end;
  logic rfm_name_held;
  logic rfm_name_load;

  assign rfm_name_cover = maint_valid && (issue_q.all_bank || (issue_q.ba == rfm_named_ba_q));
  assign rfm_name_end = rfm_name_cover || self_refresh_q || thresh_changed || !cfg.rh_rfm_same_bank;
  assign rfm_name_held = rfm_named_q && idx_held[rfm_named_ba_q];
  assign rfm_name_load = ref_sched_req.rfm_pending && !rfm_keep;

  assign rfm_keep = rfm_named_q && idx_ready[rfm_named_ba_q];
  assign rfm_ba = rfm_keep ? rfm_named_ba_q : rfm_lowest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfm_named_q    <= 1'b0;
      rfm_named_ba_q <= '0;
    end else if (rfm_name_end || rfm_name_held || rfm_name_load) begin
      rfm_named_q <= rfm_name_load && !rfm_name_end;
      if (rfm_name_load) rfm_named_ba_q <= rfm_ba;
    end
  end

  // The command list owns the DRAM while it runs, so urgency waits for it. The
  // debt keeps counting, and the register block raises the debt interrupt from
  // the reported debt whatever holds the refresh.
  always_comb begin
    ref_sched_req = '0;
    ref_sched_req.pending = (owed || pull_in || round_partial) && !self_refresh_q;
    ref_sched_req.urgent = ((owed && (debt_q >= debt_limit)) || ref_first) &&
        !init_ref_hold && !self_refresh_q;
    ref_sched_req.same_bank = ref_same_bank;
    ref_sched_req.ba = ref_same_bank ? round_next : '0;
    ref_sched_req.rfm_same_bank = cfg.rh_rfm_same_bank;
    ref_sched_req.rfm_ba = cfg.rh_rfm_same_bank ? rfm_ba : '0;
    if (cfg.rh_rfm_same_bank) ref_sched_req.rfm_pending = |idx_ready;
    else ref_sched_req.rfm_pending = (idx_want != '0) && !ref_first;
    ref_sched_req.rfm_pending &= !settling && !self_refresh_q;
    ref_sched_req.act_block = {NumGroups{idx_owed}} | ({NumBanks{block_on}} & (block_q | act_hit));
  end

  assign ref_regs_debt  = owed ? debt_q[RefDebtW-1:0] : '0;

  assign ref_init_due   = owed && !self_refresh_q;
  assign ref_init_sr_ok = (debt_q < debt_limit) && !round_partial;

endmodule
