// Refresh manager of one subchannel. An interval counter in controller cycles
// adds one owed REFab at each expiry, and every REFab the packer places pays one
// back. The request stays raised while a refresh may be sent (owed, or pulled in
// ahead up to the pull-in limit) and turns urgent at the postponement limit.
module cmb_refresh_rh
  import cmb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Only the refresh fields are read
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

  typedef logic signed [DebtW-1:0] debt_t;

  localparam debt_t DebtMax = debt_t'((1 << RefDebtW) - 1);

  // Commands seen this cycle
  logic refab_issued;
  logic sre_issued;
  logic srx_issued;

  always_comb begin
    refab_issued = 1'b0;
    sre_issued   = 1'b0;
    srx_issued   = 1'b0;
    for (int i = 0; i < NumPicks; i++) begin
      if (pack_issue_s3[i].valid) begin
        refab_issued |= (pack_issue_s3[i].cmd == CMD_REFAB);
        sre_issued |= (pack_issue_s3[i].cmd == CMD_SRE);
        srx_issued |= (pack_issue_s3[i].cmd == CMD_SRX);
      end
    end
  end

  // Self-refresh freeze
  // The device keeps its own refresh count in self-refresh, so the interval and
  // the debt stand still between SRE and SRX.
  logic self_refresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) self_refresh_q <= 1'b0;
    else if (sre_issued || srx_issued) self_refresh_q <= sre_issued;
  end

  // Interval counter
  logic [RefIntervalW-1:0] interval_left_q;
  logic                    interval_en;
  logic                    interval_expired;

  assign interval_en = cfg.ref_enable && !self_refresh_q && !init_ref_freeze;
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

  // Debt
  // A REFab beyond the pull-in floor is not credited, so the list's recovery
  // refreshes never let the controller fall further behind the device.
  debt_t debt_q;
  debt_t debt_d;
  debt_t debt_floor;
  debt_t debt_limit;

  assign debt_floor = -debt_t'({1'b0, cfg.ref_pullin});
  assign debt_limit = debt_t'({1'b0, cfg.ref_postpone});

  always_comb begin
    debt_d = debt_q;
    if (interval_expired && !refab_issued) begin
      if (debt_q != DebtMax) debt_d = debt_q + debt_t'(1);
    end else if (refab_issued && !interval_expired) begin
      if (debt_q > debt_floor) debt_d = debt_q - debt_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) debt_q <= '0;
    else if (interval_expired || refab_issued) debt_q <= debt_d;
  end

  // Request
  // Pull-in is offered only while refresh is enabled, and urgency is held back
  // while the command list runs because the list issues its own REFab.
  logic owed;
  logic pull_in;

  assign owed = (debt_q > debt_t'(0));
  assign pull_in = cfg.ref_enable && (debt_q > debt_floor);

  always_comb begin
    ref_sched_req           = '0;
    ref_sched_req.pending   = (owed || pull_in) && !self_refresh_q;
    ref_sched_req.urgent    = owed && (debt_q >= debt_limit) && !init_ref_hold && !self_refresh_q;
    ref_sched_req.same_bank = 1'b0;
    ref_sched_req.ba        = '0;
  end

  assign ref_regs_debt  = owed ? debt_q[RefDebtW-1:0] : '0;

  assign ref_init_due   = owed && !self_refresh_q;
  assign ref_init_sr_ok = (debt_q < debt_limit);

endmodule
