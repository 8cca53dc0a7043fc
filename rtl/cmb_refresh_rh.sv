// Refresh and row-hammer manager of one subchannel. An interval counter adds one
// unit of debt at each expiry, and a REFab or a whole same-bank round of four
// REFsb pays one back. Each bank keeps a rolling activation count from the
// placed commands, requests an RFM at one threshold and blocks ACTs at a second.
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

  // At most one ACT and one maintenance command are placed per cycle
  logic             refab_issued;
  logic             refsb_issued;
  logic [  BaW-1:0] refsb_ba;
  logic             sre_issued;
  logic             srx_issued;
  logic             act_issued;
  logic [BankW-1:0] act_bank;
  logic             rfm_issued;
  logic             maint_all_bank;
  logic [  BaW-1:0] maint_ba;

  always_comb begin
    refab_issued   = 1'b0;
    refsb_issued   = 1'b0;
    refsb_ba       = '0;
    sre_issued     = 1'b0;
    srx_issued     = 1'b0;
    act_issued     = 1'b0;
    act_bank       = '0;
    rfm_issued     = 1'b0;
    maint_all_bank = 1'b0;
    maint_ba       = '0;
    for (int i = 0; i < NumPicks; i++) begin
      if (pack_issue_s3[i].valid) begin
        unique case (pack_issue_s3[i].cmd)
          CMD_ACT: begin
            act_issued = 1'b1;
            act_bank   = {pack_issue_s3[i].bg, pack_issue_s3[i].ba};
          end
          CMD_REFAB: begin
            refab_issued   = 1'b1;
            maint_all_bank = 1'b1;
          end
          CMD_REFSB: begin
            refsb_issued = 1'b1;
            refsb_ba     = pack_issue_s3[i].ba;
            maint_ba     = pack_issue_s3[i].ba;
          end
          CMD_RFMAB: begin
            rfm_issued     = 1'b1;
            maint_all_bank = 1'b1;
          end
          CMD_RFMSB: begin
            rfm_issued = 1'b1;
            maint_ba   = pack_issue_s3[i].ba;
          end
          CMD_SRE: sre_issued = 1'b1;
          CMD_SRX: srx_issued = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Refresh interval and debt
  // ---------------------------------------------------------------------------

  // Self-refresh freeze
  // The device keeps its own refresh count in self-refresh, so the interval and
  // the debt stand still between SRE and SRX, and through tXS after it.
  logic self_refresh_q;
  logic frozen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) self_refresh_q <= 1'b0;
    else if (sre_issued || srx_issued) self_refresh_q <= sre_issued;
  end

  // The SRE cycle itself is frozen too, so no expiry slips in behind the
  // entry check.
  assign frozen = self_refresh_q || sre_issued || init_ref_freeze;

  // Interval counter
  logic [RefIntervalW-1:0] interval_left_q;
  logic                    interval_en;
  logic                    interval_expired;

  assign interval_en = cfg.ref_enable && !frozen;
  assign interval_expired = interval_en && (interval_left_q == RefIntervalW'(1));

  // A zero count after reset or a disable loads the interval without an expiry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) interval_left_q <= '0;
    else if (!cfg.ref_enable) interval_left_q <= '0;
    else if (interval_en) begin
      if (interval_expired || (interval_left_q == '0)) interval_left_q <= cfg.ref_interval;
      else interval_left_q <= interval_left_q - RefIntervalW'(1);
    end
  end

  // Same-bank round
  // The round completes when the last of the four indices gets its REFsb. A
  // REFab refreshes every bank, so it also ends a partly done round.
  logic [NumIdx-1:0] round_done_q;
  logic [NumIdx-1:0] round_done_set;
  logic              round_complete;
  logic              round_partial;
  logic [   BaW-1:0] round_next;

  always_comb begin
    round_done_set = round_done_q;
    if (refsb_issued) round_done_set[refsb_ba] = 1'b1;
  end

  assign round_complete = refsb_issued && (&round_done_set);
  assign round_partial  = |round_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) round_done_q <= '0;
    else if (refab_issued || round_complete) round_done_q <= '0;
    else if (refsb_issued) round_done_q <= round_done_set;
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
  // refreshes never let the controller fall further behind the device.
  logic  ref_paid;
  debt_t debt_q;
  debt_t debt_d;
  debt_t debt_floor;
  debt_t debt_limit;

  assign ref_paid   = refab_issued || round_complete;
  assign debt_floor = -debt_t'({1'b0, cfg.ref_pullin});
  assign debt_limit = debt_t'({1'b0, cfg.ref_postpone});

  always_comb begin
    debt_d = debt_q;
    if (interval_expired && !ref_paid) begin
      if (debt_q != DebtMax) debt_d = debt_q + debt_t'(1);
    end else if (ref_paid && !interval_expired) begin
      if (debt_q > debt_floor) debt_d = debt_q - debt_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) debt_q <= '0;
    else if (interval_expired || ref_paid) debt_q <= debt_d;
  end

  // ---------------------------------------------------------------------------
  // Activation counts
  // ---------------------------------------------------------------------------

  // Placed commands, registered
  // The counts are updated one cycle after placement to keep the 32 adders off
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

  // Shared decrement
  // A bank adds 1 for an ACT or subtracts the decrement of a REF or RFM that
  // covers it, never both in one cycle, because the device forbids an ACT and a
  // refresh of the same bank that close together.
  localparam int unsigned SumW = RhCountW + 1;

  typedef logic [SumW-1:0] sum_t;

  logic   maint_valid;
  count_t dec;
  sum_t   add_dec;

  assign maint_valid = issue_q.ref_cmd || issue_q.rfm_cmd;
  assign dec         = issue_q.ref_cmd ? cfg.rh_ref_dec : cfg.rh_rfm_dec;
  assign add_dec     = -sum_t'(dec);

  count_t [NumBanks-1:0] count_q;
  count_t [NumBanks-1:0] count_d;
  logic   [NumBanks-1:0] act_hit;
  logic   [NumBanks-1:0] maint_hit;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      sum_t addend;
      sum_t sum;

      // A full count takes no more ACTs, so the sum never passes CountMax
      act_hit[b]   = issue_q.act && (issue_q.act_bank == BankW'(b)) && (count_q[b] != CountMax);
      maint_hit[b] = maint_valid && (issue_q.all_bank || (issue_q.ba == BaW'(b % NumIdx)));

      if (maint_hit[b]) addend = add_dec;
      else addend = sum_t'(act_hit[b]);

      sum = {1'b0, count_q[b]} + addend;

      // Floor at zero when the decrement was larger than the count
      if (maint_hit[b] && sum[SumW-1]) count_d[b] = '0;
      else count_d[b] = sum[RhCountW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (act_hit[b] || maint_hit[b]) count_q[b] <= count_d[b];
      end
    end
  end

  // Thresholds
  logic                block_on;
  logic                rfm_on;
  logic [NumBanks-1:0] block;
  logic [NumBanks-1:0] rfm_want;

  assign block_on = (cfg.rh_block_thresh != '0);
  assign rfm_on   = (cfg.rh_rfm_thresh != '0);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      block[b]    = block_on && (count_q[b] >= cfg.rh_block_thresh);
      rfm_want[b] = rfm_on && (count_q[b] >= cfg.rh_rfm_thresh);
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // Banks wanting an RFM, by bank index
  logic [NumIdx-1:0] idx_want;

  always_comb begin
    idx_want = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (rfm_want[b]) idx_want[b%NumIdx] = 1'b1;
    end
  end

  // Refresh before RFM
  // An owed refresh whose banks include one that wants an RFM goes first and is
  // urgent at once, because the RFM would stop that bank's queued requests and
  // a refresh that is not urgent waits for them. The RFM is re-evaluated on the
  // lowered count. In the cycle after a REF or RFM the flags still show the old
  // counts, so nothing is decided from them then.
  logic              owed;
  logic              pull_in;
  logic              ref_same_bank;
  logic              ref_first;
  logic [NumIdx-1:0] idx_held;
  logic [NumIdx-1:0] idx_ready;
  logic [   BaW-1:0] rfm_ba;

  assign owed          = (debt_q > debt_t'(0));
  assign pull_in       = cfg.ref_enable && (debt_q > debt_floor);
  assign ref_same_bank = cfg.ref_same_bank;

  always_comb begin
    idx_held = '0;
    if (owed && !maint_valid) begin
      if (ref_same_bank) idx_held[round_next] = idx_want[round_next];
      else idx_held = idx_want;
    end
    ref_first = |idx_held;
    idx_ready = idx_want & ~idx_held;

    rfm_ba = '0;
    for (int i = NumIdx - 1; i >= 0; i--) begin
      if (idx_ready[i]) rfm_ba = BaW'(i);
    end
  end

  // Urgency is held back while the command list runs, because the list issues
  // its own refreshes.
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
    ref_sched_req.rfm_pending &= !maint_valid && !self_refresh_q;
    ref_sched_req.act_block = block | (act_hit & {NumBanks{block_on}});
  end

  assign ref_regs_debt  = owed ? debt_q[RefDebtW-1:0] : '0;

  assign ref_init_due   = owed && !self_refresh_q;
  assign ref_init_sr_ok = (debt_q < debt_limit) && !round_partial;

endmodule
