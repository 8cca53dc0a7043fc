// Bank state and DRAM timing of one subchannel. Every constraint is a down-counter of
// the tCK left, from the start of the next cycle, until the next command of its kind
// may start. The upper bits count whole cycles and the low three bits are the slot
// offset that applies once the cycle count is zero, so a counter drains by one cycle
// and is legal at slot k when its cycles are zero and its offset is at most k.
// Each bank has one counter, for its next PRE while open and its next ACT while
// closed, and tRCD is read from the same counter until the first CAS. Everything
// else is shared per bank group or per subchannel.
module cmb_bank_timing
  import cmb_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // Only the timings and slot occupancies are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commands placed this cycle
    input cmb_issue_t [NumPicks-1:0] pack_issue_s3,

    // Per-bank legality for the scheduler's eligibility stage
    output cmb_bank_ready_t timing_sched_ready,

    // Open row of the bank of the request inserted in the next cycle
    input  logic [BankW-1:0] arb_timing_ins_bank_s1,
    input  logic             arb_timing_ins_valid_s1,
    output logic [ RowW-1:0] timing_sched_ins_row,

    // Slots where each pick may start, none when it may not go this cycle
    input  cmb_slot_t [NumPicks-1:0]                    sched_timing_pick_s3,
    output logic      [NumPicks-1:0][SlotsPerCycle-1:0] timing_pack_legal_s3,

    // Every bank closed and no refresh or exit wait running
    output logic timing_regs_quiet
);

  // Counter widths, from the register ranges plus a slot offset
  localparam int unsigned BankWaitW = 9;  // CWL + 8 + tWR + tRP after a WRA
  localparam int unsigned GroupActW = 5;
  localparam int unsigned GroupRdW = 8;  // CWL + 8 + tWTR_L
  localparam int unsigned GroupWrW = 6;
  localparam int unsigned ScActW = 5;
  localparam int unsigned ScRdW = 8;  // CWL + 8 + tWTR_S
  localparam int unsigned ScWrW = 6;
  localparam int unsigned FawW = 7;
  localparam int unsigned FawDepth = 4;
  localparam int unsigned RfcW = 11;
  localparam int unsigned ExitW = 11;
  localparam int unsigned RefSbRdW = 8;
  localparam int unsigned SpanW = 12;

  typedef logic [SpanW-1:0] span_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;

  // One cycle less, saturating at zero
  function automatic span_t tick(span_t left);
    return (left[SpanW-1:SlotIdxW] != '0) ?
        {left[SpanW-1:SlotIdxW] - 1'b1, left[SlotIdxW-1:0]} : '0;
  endfunction

  // A span from a slot of this cycle, seen from the next cycle. The slot arrives
  // late, so only a three-bit add and a select wait for it.
  function automatic span_t after_slot(slot_idx_t slot, span_t span);
    logic  [SlotIdxW:0] low;
    span_t              carried;
    span_t              drained;
    low = {1'b0, span[SlotIdxW-1:0]} + {1'b0, slot};
    carried = {span[SpanW-1:SlotIdxW], low[SlotIdxW-1:0]};
    drained = (span[SpanW-1:SlotIdxW] != '0) ?
        {span[SpanW-1:SlotIdxW] - 1'b1, low[SlotIdxW-1:0]} : '0;
    return low[SlotIdxW] ? carried : drained;
  endfunction

  // Whether a running counter outlasts a span started at a slot of this cycle.
  // The subtraction does not wait for the slot, and only a three-bit compare does.
  function automatic logic outlasts(span_t left, span_t span, slot_idx_t slot);
    logic [SpanW:0] margin;
    margin = {1'b0, left} - {1'b0, span};
    return !margin[SpanW] && ((margin[SpanW-1:SlotIdxW] != '0) || (margin[SlotIdxW-1:0] >= slot));
  endfunction

  // Registered spans in tCK
  // The spans cross a module boundary at full width, so each is cut here to the
  // range of its registers, which keeps the arithmetic below as narrow as that.
  localparam int unsigned WrRecoveryW = $clog2(2 ** TimCwlW + BurstTck + 2 ** TimWrW);
  localparam int unsigned WrToRdLW = $clog2(2 ** TimCwlW + BurstTck + 2 ** TimWtrLW);
  localparam int unsigned WrToRdSW = $clog2(2 ** TimCwlW + BurstTck + 2 ** TimWtrSW);
  localparam int unsigned RtpRpW = $clog2(2 ** TimRtpW + 2 ** TimRpW);
  localparam int unsigned WrRecoveryRpW = $clog2(
      2 ** TimCwlW + BurstTck + 2 ** TimWrW + 2 ** TimRpW
  );

  function automatic span_t cut(span_t span, int unsigned width);
    return span & ((span_t'(1) << width) - 1'b1);
  endfunction

  logic spans_loaded_q;
  span_t span_rp_q;
  span_t span_ras_q;
  span_t span_rrd_s_q;
  span_t span_rrd_l_q;
  span_t span_ccd_s_q;
  span_t span_ccd_l_q;
  span_t span_faw_q;
  span_t span_rtp_q;
  span_t span_rtw_q;
  span_t span_rfc_ab_q;
  span_t span_rfc_sb_q;
  span_t span_xs_q;
  span_t span_xp_q;
  span_t span_refsbrd_q;
  span_t span_wr_recovery_q;
  span_t span_wr_to_rd_l_q;
  span_t span_wr_to_rd_s_q;
  span_t span_rtp_rp_q;
  span_t span_wr_recovery_rp_q;
  span_t span_rp;
  span_t span_ras;
  logic [TimRcW-1:0] rcd_margin;
  span_t span_rrd_s;
  span_t span_rrd_l;
  span_t span_ccd_s;
  span_t span_ccd_l;
  span_t span_faw;
  span_t span_rtp;
  span_t span_rtw;
  span_t span_rfc_ab;
  span_t span_rfc_sb;
  span_t span_xs;
  span_t span_xp;
  span_t span_refsbrd;
  span_t span_wr_recovery;
  span_t span_wr_to_rd_l;
  span_t span_wr_to_rd_s;
  span_t span_rtp_rp;
  span_t span_wr_recovery_rp;
  logic [SlotIdxW:0] fit_act;
  logic [SlotIdxW:0] fit_rd;
  logic [SlotIdxW:0] fit_wr;
  logic [SlotIdxW:0] fit_pre;
  logic [SlotIdxW:0] fit_refab;
  logic [SlotIdxW:0] fit_refsb;

  cmb_timing_spans #(
      .SpanW(SpanW)
  ) u_spans (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .spans_loaded_q       (spans_loaded_q),
      .span_rp_q            (span_rp_q),
      .span_ras_q           (span_ras_q),
      .span_rcd_margin_q    (rcd_margin),
      .span_rrd_s_q         (span_rrd_s_q),
      .span_rrd_l_q         (span_rrd_l_q),
      .span_ccd_s_q         (span_ccd_s_q),
      .span_ccd_l_q         (span_ccd_l_q),
      .span_faw_q           (span_faw_q),
      .span_rtp_q           (span_rtp_q),
      .span_rtw_q           (span_rtw_q),
      .span_rfc_ab_q        (span_rfc_ab_q),
      .span_rfc_sb_q        (span_rfc_sb_q),
      .span_xs_q            (span_xs_q),
      .span_xp_q            (span_xp_q),
      .span_refsbrd_q       (span_refsbrd_q),
      .span_wr_recovery_q   (span_wr_recovery_q),
      .span_wr_to_rd_l_q    (span_wr_to_rd_l_q),
      .span_wr_to_rd_s_q    (span_wr_to_rd_s_q),
      .span_rtp_rp_q        (span_rtp_rp_q),
      .span_wr_recovery_rp_q(span_wr_recovery_rp_q),
      .fit_act_q            (fit_act),
      .fit_rd_q             (fit_rd),
      .fit_wr_q             (fit_wr),
      .fit_pre_q            (fit_pre),
      .fit_refab_q          (fit_refab),
      .fit_refsb_q          (fit_refsb)
  );

  assign span_rp = cut(span_rp_q, TimRpW);
  assign span_ras = cut(span_ras_q, TimRcW);
  assign span_rrd_s = cut(span_rrd_s_q, TimRrdSW);
  assign span_rrd_l = cut(span_rrd_l_q, TimRrdLW);
  assign span_ccd_s = cut(span_ccd_s_q, TimCcdSW);
  assign span_ccd_l = cut(span_ccd_l_q, TimCcdLW);
  assign span_faw = cut(span_faw_q, TimFawW);
  assign span_rtp = cut(span_rtp_q, TimRtpW);
  assign span_rtw = cut(span_rtw_q, TimRtwW);
  assign span_rfc_ab = cut(span_rfc_ab_q, TimRfcAbW);
  assign span_rfc_sb = cut(span_rfc_sb_q, TimRfcSbW);
  assign span_xs = cut(span_xs_q, TimXsW);
  assign span_xp = cut(span_xp_q, TimXpW);
  assign span_refsbrd = cut(span_refsbrd_q, TimRefSbRdW);
  assign span_wr_recovery = cut(span_wr_recovery_q, WrRecoveryW);
  assign span_wr_to_rd_l = cut(span_wr_to_rd_l_q, WrToRdLW);
  assign span_wr_to_rd_s = cut(span_wr_to_rd_s_q, WrToRdSW);
  assign span_rtp_rp = cut(span_rtp_rp_q, RtpRpW);
  assign span_wr_recovery_rp = cut(span_wr_recovery_rp_q, WrRecoveryRpW);

  // Registered state
  logic      [NumBanks-1:0]                bank_open_q;
  logic      [NumBanks-1:0][BankWaitW-1:0] bank_wait_q;
  logic      [NumBanks-1:0]                bank_cas_seen_q;
  logic      [   NumBg-1:0][GroupActW-1:0] group_act_q;
  logic      [   NumBg-1:0][ GroupRdW-1:0] group_rd_q;
  logic      [   NumBg-1:0][ GroupWrW-1:0] group_wr_q;
  logic      [  ScActW-1:0]                sc_act_q;
  logic      [   ScRdW-1:0]                sc_rd_q;
  logic      [   ScWrW-1:0]                sc_wr_q;
  logic      [FawDepth-1:0][     FawW-1:0] faw_q;
  logic      [   NumBa-1:0][     RfcW-1:0] rfc_q;
  logic      [   ExitW-1:0]                exit_q;
  logic      [RefSbRdW-1:0]                refsbrd_q;
  logic                                    self_refresh_q;
  logic                                    power_down_q;

  // Picks
  // Picks 0 to 2 carry only a CAS, an ACT and a PRE. The maintenance pick carries
  // refresh, power and command list entries (PREA and PRESB among them), and a bank
  // command there is looked up in place of the pick of its kind, which is empty
  // while the list runs. A pick that holds nothing has every field zero, so each
  // lookup takes its bank as the OR of its own pick's fields and the maintenance
  // pick's under a decode of its command, and the bank bits reach the 32-way
  // selects a few gates after the clock edge. The valid bits are never used,
  // because the scheduler may clear them late in the cycle. The bound checker
  // holds the scheduler to both rules.
  // The lookups read the command and bank only
  /* verilator lint_off UNUSEDSIGNAL */
  cmb_slot_t                               cas_pick;
  cmb_slot_t                               act_pick;
  cmb_slot_t                               pre_pick;
  cmb_slot_t                               maint_pick;
  cmb_slot_t                               cas_query;
  cmb_slot_t                               act_query;
  cmb_slot_t                               pre_query;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_cas_cmd(cmb_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_WR);
  endfunction

  function automatic logic is_pre_cmd(cmb_cmd_e cmd);
    return (cmd == CMD_PRE) || (cmd == CMD_PREA) || (cmd == CMD_PRESB);
  endfunction

  function automatic logic is_ref_cmd(cmb_cmd_e cmd);
    return (cmd == CMD_REFAB) || (cmd == CMD_REFSB) || (cmd == CMD_RFMAB) || (cmd == CMD_RFMSB);
  endfunction

  function automatic logic is_power_cmd(cmb_cmd_e cmd);
    return (cmd == CMD_SRE) || (cmd == CMD_SRX) || (cmd == CMD_PDE) || (cmd == CMD_PDX);
  endfunction

  function automatic cmb_slot_t merge_picks(cmb_slot_t own, logic maint_kind);
    return own | (sched_timing_pick_s3[PICK_MAINT] & {$bits(cmb_slot_t){maint_kind}});
  endfunction

  logic cas_own;
  logic act_own;
  logic pre_own;
  logic cas_from_maint;
  logic act_from_maint;
  logic pre_from_maint;

  assign cas_pick       = sched_timing_pick_s3[PICK_CAS];
  assign act_pick       = sched_timing_pick_s3[PICK_ACT];
  assign pre_pick       = sched_timing_pick_s3[PICK_PRE];
  assign maint_pick     = sched_timing_pick_s3[PICK_MAINT];
  assign cas_own        = is_cas_cmd(cas_pick.cmd);
  assign act_own        = (act_pick.cmd == CMD_ACT);
  assign pre_own        = (pre_pick.cmd == CMD_PRE);
  assign cas_from_maint = is_cas_cmd(maint_pick.cmd);
  assign act_from_maint = (maint_pick.cmd == CMD_ACT);
  assign pre_from_maint = is_pre_cmd(maint_pick.cmd);
  assign cas_query      = merge_picks(cas_pick, cas_from_maint);
  assign act_query      = merge_picks(act_pick, act_from_maint);
  assign pre_query      = merge_picks(pre_pick, pre_from_maint);

  logic [BankW-1:0] cas_bank;
  logic [BankW-1:0] act_bank;
  logic [BankW-1:0] pre_bank;
  logic [  BgW-1:0] cas_bg;
  logic             cas_is_rd;

  assign cas_bank  = {cas_query.bg, cas_query.ba};
  assign act_bank  = {act_query.bg, act_query.ba};
  assign pre_bank  = {pre_query.bg, pre_query.ba};
  assign cas_bg    = cas_query.bg;
  assign cas_is_rd = (cas_query.cmd == CMD_RD);

  // Bank lookups. The CAS bank's counter also feeds the update below, and it
  // follows the registered pick, so it is ready long before the placed slot.
  span_t cas_query_wait;

  assign cas_query_wait = span_t'(bank_wait_q[cas_bank]);

  // Placed commands by kind
  // The packer never places two commands covering one bank. Refresh and power
  // commands only come from the maintenance pick, because the queries give no slot
  // to them anywhere else. Each kind reads only some fields of its command.
  /* verilator lint_off UNUSEDSIGNAL */
  cmb_issue_t act_issue;
  cmb_issue_t cas_issue;
  cmb_issue_t pre_issue;
  cmb_issue_t ref_issue;
  cmb_issue_t power_issue;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic cmb_issue_t own_or_maint(cmb_issue_t own, logic maint_kind);
    return maint_kind ? pack_issue_s3[PICK_MAINT] : own;
  endfunction

  always_comb begin
    cmb_cmd_e maint_cmd;
    maint_cmd = maint_pick.cmd;
    act_issue = own_or_maint(pack_issue_s3[PICK_ACT], act_from_maint);
    cas_issue = own_or_maint(pack_issue_s3[PICK_CAS], cas_from_maint);
    pre_issue = own_or_maint(pack_issue_s3[PICK_PRE], pre_from_maint);
    ref_issue = pack_issue_s3[PICK_MAINT];
    ref_issue.valid = pack_issue_s3[PICK_MAINT].valid && is_ref_cmd(maint_cmd);
    power_issue = pack_issue_s3[PICK_MAINT];
    power_issue.valid = pack_issue_s3[PICK_MAINT].valid && is_power_cmd(maint_cmd);
  end

  logic ref_all_bank;
  logic exit_issued;

  assign ref_all_bank = (maint_pick.cmd == CMD_REFAB) || (maint_pick.cmd == CMD_RFMAB);
  assign exit_issued  = power_issue.valid &&
                        ((maint_pick.cmd == CMD_SRX) || (maint_pick.cmd == CMD_PDX));

  // New constraints from this cycle's commands
  // The placed slot and valid bits come last in the cycle, so everything that
  // depends only on the picks and the counters is worked out before them.
  // Each one is cut to the width of the counters it loads
  /* verilator lint_off UNUSEDSIGNAL */
  span_t act_to_pre;
  span_t act_to_group;
  span_t act_to_sc;
  span_t act_to_faw;
  span_t cas_to_pre;
  span_t cas_ap_to_act;
  span_t cas_to_bank;
  span_t cas_to_group_rd;
  span_t cas_to_group_wr;
  span_t cas_to_sc_rd;
  span_t cas_to_sc_wr;
  span_t pre_to_act;
  span_t ref_to_any;
  span_t refsb_to_act;
  span_t exit_to_any;
  /* verilator lint_on UNUSEDSIGNAL */

  assign act_to_pre   = after_slot(act_issue.slot, span_ras);
  assign act_to_group = after_slot(act_issue.slot, span_rrd_l);
  assign act_to_sc    = after_slot(act_issue.slot, span_rrd_s);
  assign act_to_faw   = after_slot(act_issue.slot, span_faw);

  // The bank's PRE wait includes tRAS and earlier CAS recoveries. An auto-precharge
  // starts at the later of that wait and its own recovery, and the next ACT waits
  // tRP after it.
  span_t cas_recovery;
  span_t cas_recovery_rp;
  logic  cas_wait_holds;

  assign cas_recovery = cas_is_rd ? span_rtp : span_wr_recovery;
  assign cas_recovery_rp = cas_is_rd ? span_rtp_rp : span_wr_recovery_rp;
  assign cas_wait_holds = outlasts(cas_query_wait, cas_recovery, cas_issue.slot);
  assign cas_to_pre = cas_wait_holds ? tick(
      cas_query_wait
  ) : after_slot(
      cas_issue.slot, cas_recovery
  );
  assign cas_ap_to_act = cas_wait_holds ? tick(
      cas_query_wait + span_rp
  ) : after_slot(
      cas_issue.slot, cas_recovery_rp
  );
  assign cas_to_bank = cas_issue.ap ? cas_ap_to_act : cas_to_pre;

  // Zero flags of the new bank waits
  // The bank summaries read a registered zero flag of every bank wait, which keeps
  // the wait select and compare off the legality path. The flag of a new wait is
  // worked out for each start slot in advance, so the placed slot only selects it.
  typedef logic [BankWaitW-1:0] bank_wait_t;

  function automatic logic wait_zero(bank_wait_t wait_cut);
    return wait_cut == '0;
  endfunction

  logic [SlotsPerCycle-1:0] act_to_pre_zero_at;
  logic [SlotsPerCycle-1:0] cas_to_pre_zero_at;
  logic [SlotsPerCycle-1:0] cas_ap_to_act_zero_at;
  logic [SlotsPerCycle-1:0] pre_to_act_zero_at;
  logic                     act_to_pre_zero;
  logic                     cas_to_bank_zero;
  logic                     pre_to_act_zero;

  for (genvar k = 0; k < SlotsPerCycle; k++) begin : g_slot_zero
    localparam slot_idx_t Slot = slot_idx_t'(k);

    logic wait_holds;

    assign wait_holds = outlasts(cas_query_wait, cas_recovery, Slot);
    assign act_to_pre_zero_at[k] = wait_zero(bank_wait_t'(after_slot(Slot, span_ras)));
    assign cas_to_pre_zero_at[k] = wait_zero(
        bank_wait_t'(wait_holds ? tick(cas_query_wait) : after_slot(Slot, cas_recovery))
    );
    assign cas_ap_to_act_zero_at[k] = wait_zero(
        bank_wait_t'(wait_holds ? tick(cas_query_wait + span_rp) :
            after_slot(Slot, cas_recovery_rp))
    );
    assign pre_to_act_zero_at[k] = wait_zero(bank_wait_t'(after_slot(Slot, span_rp)));
  end

  assign act_to_pre_zero = act_to_pre_zero_at[act_issue.slot];
  assign cas_to_bank_zero = cas_issue.ap ? cas_ap_to_act_zero_at[cas_issue.slot] :
      cas_to_pre_zero_at[cas_issue.slot];
  assign pre_to_act_zero = pre_to_act_zero_at[pre_issue.slot];

  // A RD or WR only goes out once the counter of its own kind has run out, so that
  // counter is simply reloaded. The counter of the other kind may still be longer.
  span_t group_rd_left;
  span_t sc_rd_left;
  span_t sc_wr_left;

  assign group_rd_left = span_t'(group_rd_q[cas_bg]);
  assign sc_rd_left    = span_t'(sc_rd_q);
  assign sc_wr_left    = span_t'(sc_wr_q);

  always_comb begin
    if (cas_is_rd) begin
      cas_to_group_rd = after_slot(cas_issue.slot, span_ccd_l);
      cas_to_sc_rd = after_slot(cas_issue.slot, span_ccd_s);
      cas_to_sc_wr = outlasts(sc_wr_left, span_rtw, cas_issue.slot) ? tick(sc_wr_left) :
          after_slot(cas_issue.slot, span_rtw);
    end else begin
      cas_to_group_rd = outlasts(group_rd_left, span_wr_to_rd_l, cas_issue.slot) ?
          tick(group_rd_left) : after_slot(cas_issue.slot, span_wr_to_rd_l);
      cas_to_sc_rd = outlasts(sc_rd_left, span_wr_to_rd_s, cas_issue.slot) ? tick(sc_rd_left) :
          after_slot(cas_issue.slot, span_wr_to_rd_s);
      cas_to_sc_wr = after_slot(cas_issue.slot, span_ccd_s);
    end
  end

  assign cas_to_group_wr = after_slot(cas_issue.slot, span_ccd_l);
  assign pre_to_act = after_slot(pre_issue.slot, span_rp);
  assign ref_to_any = after_slot(ref_issue.slot, ref_all_bank ? span_rfc_ab : span_rfc_sb);
  assign refsb_to_act = after_slot(ref_issue.slot, span_refsbrd);
  assign exit_to_any = after_slot(
      power_issue.slot, (maint_pick.cmd == CMD_SRX) ? span_xs : span_xp
  );

  // Bank state
  // The bank counters take a cycle's commands one cycle late, which keeps their
  // load into 32 banks off the placement path. The new wait of each kind is
  // registered with the banks it covers, and bank_wait_now is the exact wait at
  // the start of the cycle. The packer lookups read bank_wait_q, which is exact
  // for every bank that no command covered in the previous cycle, and a pick to a
  // bank that one did cover is given no slot (bank_busy).
  logic [ NumBanks-1:0]                act_hit_q;
  logic [ NumBanks-1:0]                cas_hit_q;
  logic [ NumBanks-1:0]                pre_hit_q;
  logic [ NumBanks-1:0]                bank_busy;
  logic [BankWaitW-1:0]                act_to_pre_q;
  logic [BankWaitW-1:0]                cas_to_bank_q;
  logic [BankWaitW-1:0]                pre_to_act_q;
  logic [ NumBanks-1:0][BankWaitW-1:0] bank_wait_now;
  logic [ NumBanks-1:0][BankWaitW-1:0] bank_wait_next;
  logic [ NumBanks-1:0]                bank_zero_q;

  logic [ NumBanks-1:0]                act_hit;
  logic [ NumBanks-1:0]                cas_hit;
  logic [ NumBanks-1:0]                ap_hit;
  logic [ NumBanks-1:0]                pre_hit;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam logic [BgW-1:0] Bg = BgW'(b / NumBa);
    localparam logic [BaW-1:0] Ba = BaW'(b % NumBa);

    logic pre_covers;

    always_comb begin
      unique case (pre_query.cmd)
        CMD_PREA:  pre_covers = 1'b1;
        CMD_PRESB: pre_covers = (pre_query.ba == Ba);
        default:   pre_covers = (pre_bank == {Bg, Ba});
      endcase
    end

    // A PRE to a closed bank waits for the bank's ACT wait to run out and then
    // restarts tRP, as if the bank had been open
    assign act_hit[b] = act_issue.valid && (act_bank == BankW'(b));
    assign cas_hit[b] = cas_issue.valid && (cas_bank == BankW'(b));
    assign ap_hit[b]  = cas_hit[b] && cas_issue.ap;
    assign pre_hit[b] = pre_issue.valid && pre_covers;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_open_q[b] <= 1'b0;
        bank_cas_seen_q[b] <= 1'b0;
      end else begin
        bank_open_q[b] <= (bank_open_q[b] || act_hit[b]) && !pre_hit[b] && !ap_hit[b];
        bank_cas_seen_q[b] <= (bank_cas_seen_q[b] || cas_hit[b]) && !act_hit[b];
      end
    end

    // At most one of the three covers a bank in any cycle
    always_comb begin
      if (act_hit_q[b]) bank_wait_now[b] = act_to_pre_q;
      else if (cas_hit_q[b]) bank_wait_now[b] = cas_to_bank_q;
      else if (pre_hit_q[b]) bank_wait_now[b] = pre_to_act_q;
      else bank_wait_now[b] = bank_wait_q[b];
    end

    assign bank_wait_next[b] = BankWaitW'(tick(span_t'(bank_wait_now[b])));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bank_wait_q[b] <= '0;
      else bank_wait_q[b] <= bank_wait_next[b];
    end

    // Follows bank_wait_now == 0 in every cycle
    logic zero_next;

    always_comb begin
      if (act_hit[b]) zero_next = act_to_pre_zero;
      else if (cas_hit[b]) zero_next = cas_to_bank_zero;
      else if (pre_hit[b]) zero_next = pre_to_act_zero;
      else zero_next = (bank_wait_next[b] == '0);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bank_zero_q[b] <= 1'b1;
      else bank_zero_q[b] <= zero_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_hit_q <= '0;
      cas_hit_q <= '0;
      pre_hit_q <= '0;
    end else begin
      act_hit_q <= act_hit;
      cas_hit_q <= cas_hit;
      pre_hit_q <= pre_hit;
    end
  end

  // The new waits are only read where a hit bit is set
  always_ff @(posedge clk) begin
    act_to_pre_q  <= BankWaitW'(act_to_pre);
    cas_to_bank_q <= BankWaitW'(cas_to_bank);
    pre_to_act_q  <= BankWaitW'(pre_to_act);
  end

  assign bank_busy = act_hit_q | cas_hit_q | pre_hit_q;

  // Bank group counters
  for (genvar g = 0; g < NumBg; g++) begin : g_group
    logic act_in_group;
    logic cas_in_group;
    logic wr_in_group;

    assign act_in_group = act_issue.valid && (act_query.bg == BgW'(g));
    assign cas_in_group = cas_issue.valid && (cas_bg == BgW'(g));
    assign wr_in_group  = cas_in_group && !cas_is_rd;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_act_q[g] <= '0;
        group_rd_q[g]  <= '0;
        group_wr_q[g]  <= '0;
      end else begin
        group_act_q[g] <= GroupActW'(act_in_group ? act_to_group : tick(span_t'(group_act_q[g])));
        group_rd_q[g]  <= GroupRdW'(cas_in_group ? cas_to_group_rd : tick(span_t'(group_rd_q[g])));
        group_wr_q[g]  <= GroupWrW'(wr_in_group ? cas_to_group_wr : tick(span_t'(group_wr_q[g])));
      end
    end
  end

  // Subchannel counters
  // A refresh or exit goes out only once its own counters have run out, so they
  // are reloaded without a compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_act_q <= '0;
      sc_rd_q  <= '0;
      sc_wr_q  <= '0;
      faw_q    <= '0;
      rfc_q    <= '0;
      exit_q   <= '0;
      refsbrd_q <= '0;
    end else begin
      sc_act_q <= ScActW'(act_issue.valid ? act_to_sc : tick(span_t'(sc_act_q)));
      sc_rd_q  <= ScRdW'(cas_issue.valid ? cas_to_sc_rd : tick(span_t'(sc_rd_q)));
      sc_wr_q  <= ScWrW'(cas_issue.valid ? cas_to_sc_wr : tick(span_t'(sc_wr_q)));

      for (int j = 0; j < FawDepth; j++) begin
        if (!act_issue.valid) faw_q[j] <= FawW'(tick(span_t'(faw_q[j])));
        else if (j == 0) faw_q[j] <= FawW'(act_to_faw);
        else faw_q[j] <= FawW'(tick(span_t'(faw_q[j-1])));
      end

      for (int a = 0; a < NumBa; a++) begin
        if (ref_issue.valid && (ref_all_bank || (maint_pick.ba == BaW'(a)))) begin
          rfc_q[a] <= RfcW'(ref_to_any);
        end else begin
          rfc_q[a] <= RfcW'(tick(span_t'(rfc_q[a])));
        end
      end

      exit_q <= ExitW'(exit_issued ? exit_to_any : tick(span_t'(exit_q)));

      // tREFSBRD also holds a REFsb to the same index, which tRFC_sb holds longer
      refsbrd_q <= RefSbRdW'((ref_issue.valid && !ref_all_bank) ? refsb_to_act :
          tick(span_t'(refsbrd_q)));
    end
  end

  // Power state
  // An exit from a state we do not know about is sent anyway, because the device
  // treats it as a NOP (reset recovery relies on it).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_refresh_q <= 1'b0;
      power_down_q   <= 1'b0;
    end else if (power_issue.valid) begin
      if (maint_pick.cmd == CMD_SRE) self_refresh_q <= 1'b1;
      if (maint_pick.cmd == CMD_SRX) self_refresh_q <= 1'b0;
      if (maint_pick.cmd == CMD_PDE) power_down_q <= 1'b1;
      if (maint_pick.cmd == CMD_PDX) power_down_q <= 1'b0;
    end
  end

  // Quiet status for the register lock
  logic quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b1;
    end else begin
      quiet_q <= !(|bank_open_q) && !(|rfc_q) && (exit_q == '0);
    end
  end

  assign timing_regs_quiet = quiet_q;

  // Nothing is placed before the registered spans have been loaded once
  logic awake;

  assign awake = spans_loaded_q && !self_refresh_q && !power_down_q;

  // Scheduler readiness and bank summaries
  logic [NumBanks-1:0] bank_rcd_ok;
  logic [NumBanks-1:0] rcd_ready_q;
  logic [NumBa-1:0] ba_idle;
  logic [NumBa-1:0] ba_pre_idle;
  logic             all_idle;
  logic             all_pre_idle;

  cmb_timing_ready #(
      .SpanW    (SpanW),
      .BankWaitW(BankWaitW),
      .GroupActW(GroupActW),
      .GroupRdW (GroupRdW),
      .GroupWrW (GroupWrW),
      .ScActW   (ScActW),
      .ScRdW    (ScRdW),
      .ScWrW    (ScWrW),
      .FawW     (FawW),
      .RfcW     (RfcW),
      .ExitW    (ExitW),
      .RefSbRdW (RefSbRdW)
  ) u_ready (
      .awake             (awake),
      .bank_open_q       (bank_open_q),
      .bank_wait_q       (bank_wait_now),
      .bank_zero_q       (bank_zero_q),
      .bank_cas_seen_q   (bank_cas_seen_q),
      .group_act_q       (group_act_q),
      .group_rd_q        (group_rd_q),
      .group_wr_q        (group_wr_q),
      .sc_act_q          (sc_act_q),
      .sc_rd_q           (sc_rd_q),
      .sc_wr_q           (sc_wr_q),
      .faw_oldest_q      (faw_q[FawDepth-1]),
      .rfc_q             (rfc_q),
      .exit_q            (exit_q),
      .refsbrd_q         (refsbrd_q),
      .span_rcd_margin_q (rcd_margin),
      .fit_act_q         (fit_act),
      .fit_rd_q          (fit_rd),
      .fit_wr_q          (fit_wr),
      .fit_pre_q         (fit_pre),
      .fit_refab_q       (fit_refab),
      .fit_refsb_q       (fit_refsb),
      .bank_rcd_ok       (bank_rcd_ok),
      .ba_idle           (ba_idle),
      .ba_pre_idle       (ba_pre_idle),
      .all_idle          (all_idle),
      .all_pre_idle      (all_pre_idle),
      .timing_sched_ready(timing_sched_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rcd_ready_q <= '0;
    else rcd_ready_q <= bank_rcd_ok;
  end

  // Open rows in a register file
  // Every cycle with an ACT pick writes its row to its bank while the bank is
  // closed, placed or not, so the write needs no placed bit. A closed bank's row
  // is never read, and a placed ACT leaves the row it wrote. A read of the bank
  // written at the same edge returns the old word, so that row is bypassed.
  logic             row_wr_en;
  logic [ RowW-1:0] row_rd_data;
  logic             row_bypass_q;
  logic [ RowW-1:0] row_bypass_data_q;

  assign row_wr_en = (act_own || act_from_maint) && !bank_open_q[act_bank];

  cmb_ram_rf #(
      .Width(RowW),
      .Depth(NumBanks)
  ) u_rows (
      .clk    (clk),
      .wr_en  (row_wr_en),
      .wr_addr(act_bank),
      .wr_data(act_query.addr),
      .rd_en  (arb_timing_ins_valid_s1),
      .rd_addr(arb_timing_ins_bank_s1),
      .rd_data(row_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_bypass_q <= 1'b0;
    else if (arb_timing_ins_valid_s1) begin
      row_bypass_q <= row_wr_en && (act_bank == arb_timing_ins_bank_s1);
    end
  end

  always_ff @(posedge clk) begin
    if (arb_timing_ins_valid_s1) row_bypass_data_q <= act_query.addr;
  end

  assign timing_sched_ins_row = row_bypass_q ? row_bypass_data_q : row_rd_data;

  // Legal start slots of each pick
  cmb_timing_query #(
      .SpanW    (SpanW),
      .BankWaitW(BankWaitW),
      .GroupActW(GroupActW),
      .GroupRdW (GroupRdW),
      .GroupWrW (GroupWrW),
      .ScActW   (ScActW),
      .ScRdW    (ScRdW),
      .ScWrW    (ScWrW),
      .FawW     (FawW),
      .RfcW     (RfcW),
      .ExitW    (ExitW),
      .RefSbRdW (RefSbRdW)
  ) u_query (
      .spans_loaded_q      (spans_loaded_q),
      .awake               (awake),
      .sched_timing_pick_s3(sched_timing_pick_s3),
      .cas_own             (cas_own),
      .act_own             (act_own),
      .pre_own             (pre_own),
      .cas_bank            (cas_bank),
      .act_bank            (act_bank),
      .pre_bank            (pre_bank),
      .bank_open_q         (bank_open_q),
      .bank_busy           (bank_busy),
      .rcd_ready_q         (rcd_ready_q),
      .bank_wait_q         (bank_wait_q),
      .group_act_q         (group_act_q),
      .group_rd_q          (group_rd_q),
      .group_wr_q          (group_wr_q),
      .sc_act_q            (sc_act_q),
      .sc_rd_q             (sc_rd_q),
      .sc_wr_q             (sc_wr_q),
      .faw_oldest_q        (faw_q[FawDepth-1]),
      .rfc_q               (rfc_q),
      .exit_q              (exit_q),
      .refsbrd_q           (refsbrd_q),
      .ba_idle             (ba_idle),
      .ba_pre_idle         (ba_pre_idle),
      .all_idle            (all_idle),
      .all_pre_idle        (all_pre_idle),
      .timing_pack_legal_s3(timing_pack_legal_s3)
  );

endmodule
