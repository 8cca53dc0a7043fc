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
    output cmb_open_row_t   timing_sched_open_row,

    // Earliest legal slot of each pick (SlotsPerCycle when none this cycle)
    input  cmb_slot_t [NumPicks-1:0]      pack_timing_query_s3,
    output logic      [NumPicks-1:0][3:0] timing_pack_earliest_s3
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
  localparam int unsigned SpanW = 12;

  typedef logic [SpanW-1:0] span_t;
  typedef logic [SlotsPerCycle-1:0] slot_mask_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;

  // One cycle less, saturating at zero
  function automatic span_t tick(span_t left);
    return (left[SpanW-1:SlotIdxW] != '0) ?
        {left[SpanW-1:SlotIdxW] - 1'b1, left[SlotIdxW-1:0]} : '0;
  endfunction

  function automatic span_t after_slot(slot_idx_t slot, span_t span);
    return tick(span + span_t'(slot));
  endfunction

  function automatic span_t later(span_t a, span_t b);
    return (a > b) ? a : b;
  endfunction

  // Bit k set when the counter allows a command at slot k
  function automatic slot_mask_t legal_from(span_t left);
    slot_mask_t mask;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      mask[k] = (left[SpanW-1:SlotIdxW] == '0) && (left[SlotIdxW-1:0] <= slot_idx_t'(k));
    end
    return mask;
  endfunction

  function automatic logic [3:0] first_slot(slot_mask_t mask);
    logic [3:0] slot;
    slot = 4'(SlotsPerCycle);
    for (int k = SlotsPerCycle - 1; k >= 0; k--) if (mask[k]) slot = 4'(k);
    return slot;
  endfunction

  // Last start slot that leaves room for a command of the given occupancy
  typedef struct packed {
    logic      possible;
    slot_idx_t slot;
  } fit_t;

  function automatic fit_t fit_of(logic [OccW-1:0] occ);
    fit_t fit;
    logic [OccW-1:0] slots;
    slots        = (occ == '0) ? OccW'(1) : occ;
    fit.possible = (slots <= OccW'(SlotsPerCycle));
    fit.slot     = slot_idx_t'(OccW'(SlotsPerCycle) - slots);
    return fit;
  endfunction

  function automatic logic fits(span_t left, fit_t fit);
    return fit.possible && (left[SpanW-1:SlotIdxW] == '0) && (left[SlotIdxW-1:0] <= fit.slot);
  endfunction

  // Spans in tCK
  span_t span_rcd;
  span_t span_rp;
  span_t span_ras;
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
  span_t span_wr_recovery;
  span_t span_wr_to_rd_l;
  span_t span_wr_to_rd_s;

  assign span_rcd = span_t'(cfg.tim.rcd);
  assign span_rp = span_t'(cfg.tim.rp);
  assign span_rrd_s = span_t'(cfg.tim.rrd_s);
  assign span_rrd_l = span_t'(cfg.tim.rrd_l);
  assign span_ccd_s = span_t'(cfg.tim.ccd_s);
  assign span_ccd_l = span_t'(cfg.tim.ccd_l);
  assign span_faw = span_t'(cfg.tim.faw);
  assign span_rtp = span_t'(cfg.tim.rtp);
  assign span_rtw = span_t'(cfg.tim.rtw);
  assign span_rfc_ab = span_t'(cfg.tim.rfc_ab);
  assign span_rfc_sb = span_t'(cfg.tim.rfc_sb);
  assign span_xs = span_t'(cfg.tim.xs);
  assign span_xp = span_t'(cfg.tim.xp);
  assign span_wr_recovery = span_t'(cfg.tim.cwl) + span_t'(BurstTck) + span_t'(cfg.tim.wr);
  assign span_wr_to_rd_l = span_t'(cfg.tim.cwl) + span_t'(BurstTck) + span_t'(cfg.tim.wtr_l);
  assign span_wr_to_rd_s = span_t'(cfg.tim.cwl) + span_t'(BurstTck) + span_t'(cfg.tim.wtr_s);

  // The bank counter does not remember the ACT once the bank is closed, so tRC is
  // folded into the earliest PRE: with tRAS raised to tRC - tRP, PRE + tRP can never
  // come before ACT + tRC. DDR5 defines tRC as tRAS + tRP and tRCD below tRAS, where
  // neither raise changes anything.
  assign span_ras = later(
      later(
          span_t'(cfg.tim.ras), span_rcd
      ),
      (cfg.tim.rc > TimRcW'(cfg.tim.rp)) ? span_t'(cfg.tim.rc) - span_rp : '0
  );

  // Until the first CAS after an ACT the bank counter still runs down from that
  // ACT, so tRCD has passed once it is at most this far from zero. The span above
  // is never shorter than tRCD, which keeps it positive.
  span_t rcd_margin;

  assign rcd_margin = span_ras - span_rcd;

  // Registered state
  logic      [NumBanks-1:0]                bank_open_q;
  logic      [NumBanks-1:0][     RowW-1:0] bank_row_q;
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
  logic                                    self_refresh_q;
  logic                                    power_down_q;

  // Picks
  // Picks 0 to 2 carry only a CAS, an ACT and a PRE (or PREA, PRESB). The
  // maintenance pick carries refresh, power and command list entries, and a bank
  // command there is looked up in place of the pick of its kind, which is empty
  // while the list runs. When both hold one, the maintenance pick gets no slot.
  // The lookups read the command and bank only
  /* verilator lint_off UNUSEDSIGNAL */
  cmb_slot_t                               cas_pick;
  cmb_slot_t                               act_pick;
  cmb_slot_t                               pre_pick;
  cmb_slot_t                               maint_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    cas_own;
  logic                                    act_own;
  logic                                    pre_own;

  assign cas_pick   = pack_timing_query_s3[PICK_CAS];
  assign act_pick   = pack_timing_query_s3[PICK_ACT];
  assign pre_pick   = pack_timing_query_s3[PICK_PRE];
  assign maint_pick = pack_timing_query_s3[PICK_MAINT];
  assign cas_own    = cas_pick.valid && ((cas_pick.cmd == CMD_RD) || (cas_pick.cmd == CMD_WR));
  assign act_own    = act_pick.valid && (act_pick.cmd == CMD_ACT);
  assign pre_own    = pre_pick.valid && (pre_pick.cmd == CMD_PRE);

  logic [BankW-1:0] cas_query_bank;
  logic [BankW-1:0] act_query_bank;
  logic [BankW-1:0] pre_query_bank;
  logic [  BgW-1:0] cas_query_bg;
  logic [  BgW-1:0] act_query_bg;
  logic [  BaW-1:0] act_query_ba;
  logic [  BaW-1:0] pre_query_ba;

  assign cas_query_bank = cas_own ? {cas_pick.bg, cas_pick.ba} : {maint_pick.bg, maint_pick.ba};
  assign act_query_bank = act_own ? {act_pick.bg, act_pick.ba} : {maint_pick.bg, maint_pick.ba};
  assign pre_query_bank = pre_own ? {pre_pick.bg, pre_pick.ba} : {maint_pick.bg, maint_pick.ba};
  assign cas_query_bg   = cas_query_bank[BankW-1:BaW];
  assign act_query_bg   = act_query_bank[BankW-1:BaW];
  assign act_query_ba   = act_query_bank[BaW-1:0];
  assign pre_query_ba   = pre_query_bank[BaW-1:0];

  // Bank lookups. The CAS bank's counter also feeds the update below, and it
  // follows the registered pick, so it is ready long before the placed slot.
  span_t cas_query_wait;
  logic  cas_query_open;
  logic  cas_query_seen;

  assign cas_query_wait = span_t'(bank_wait_q[cas_query_bank]);
  assign cas_query_open = bank_open_q[cas_query_bank];
  assign cas_query_seen = bank_cas_seen_q[cas_query_bank];

  // Placed commands by kind
  // The packer places at most one command of each kind per cycle and never two
  // commands covering one bank, so each counter below has one source. A kind comes
  // from its own pick or from the maintenance pick, and refresh and power commands
  // only from the latter, because the queries give no slot to anything else.
  // Each kind reads only some fields of its command.
  /* verilator lint_off UNUSEDSIGNAL */
  cmb_issue_t act_issue;
  cmb_issue_t cas_issue;
  cmb_issue_t pre_issue;
  cmb_issue_t ref_issue;
  cmb_issue_t power_issue;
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

  function automatic cmb_issue_t own_or_maint(cmb_issue_t own, logic own_kind, logic maint_kind);
    cmb_issue_t issue;
    issue = (own.valid && own_kind) ? own : pack_issue_s3[PICK_MAINT];
    issue.valid = (own.valid && own_kind) || (pack_issue_s3[PICK_MAINT].valid && maint_kind);
    return issue;
  endfunction

  always_comb begin
    cmb_cmd_e maint_cmd;
    maint_cmd = pack_issue_s3[PICK_MAINT].cmd;
    act_issue = own_or_maint(pack_issue_s3[PICK_ACT], pack_issue_s3[PICK_ACT].cmd == CMD_ACT,
                             maint_cmd == CMD_ACT);
    cas_issue = own_or_maint(pack_issue_s3[PICK_CAS], is_cas_cmd(pack_issue_s3[PICK_CAS].cmd),
                             is_cas_cmd(maint_cmd));
    pre_issue = own_or_maint(pack_issue_s3[PICK_PRE], is_pre_cmd(pack_issue_s3[PICK_PRE].cmd),
                             is_pre_cmd(maint_cmd));
    ref_issue = pack_issue_s3[PICK_MAINT];
    ref_issue.valid = pack_issue_s3[PICK_MAINT].valid && is_ref_cmd(maint_cmd);
    power_issue = pack_issue_s3[PICK_MAINT];
    power_issue.valid = pack_issue_s3[PICK_MAINT].valid && is_power_cmd(maint_cmd);
  end

  logic [BankW-1:0] act_bank;
  logic [BankW-1:0] cas_bank;
  logic             cas_is_rd;
  logic             ref_all_bank;
  logic             exit_issued;

  assign act_bank = {act_issue.bg, act_issue.ba};
  assign cas_bank = {cas_issue.bg, cas_issue.ba};
  assign cas_is_rd = (cas_issue.cmd == CMD_RD);
  assign ref_all_bank = (ref_issue.cmd == CMD_REFAB) || (ref_issue.cmd == CMD_RFMAB);
  assign exit_issued  = power_issue.valid &&
                        ((power_issue.cmd == CMD_SRX) || (power_issue.cmd == CMD_PDX));

  // New constraints from this cycle's commands
  // Each one is cut to the width of the counters it loads
  /* verilator lint_off UNUSEDSIGNAL */
  span_t act_to_pre;
  span_t act_to_group;
  span_t act_to_sc;
  span_t act_to_faw;
  span_t cas_close;
  span_t cas_to_pre;
  span_t cas_ap_to_act;
  span_t cas_to_bank;
  span_t cas_to_group_rd;
  span_t cas_to_group_wr;
  span_t cas_to_sc_rd;
  span_t cas_to_sc_wr;
  span_t pre_to_act;
  span_t ref_to_any;
  span_t exit_to_any;
  /* verilator lint_on UNUSEDSIGNAL */

  assign act_to_pre = after_slot(act_issue.slot, span_ras);
  assign act_to_group = after_slot(act_issue.slot, span_rrd_l);
  assign act_to_sc = after_slot(act_issue.slot, span_rrd_s);
  assign act_to_faw = after_slot(act_issue.slot, span_faw);

  // The bank's PRE wait includes tRAS and earlier CAS recoveries. An auto-precharge
  // starts at the later of that wait and its own recovery, and the next ACT waits
  // tRP after it.
  assign cas_close = later(
      span_t'(cas_query_wait), span_t'(cas_issue.slot) + (cas_is_rd ? span_rtp : span_wr_recovery)
  );
  assign cas_to_pre = tick(cas_close);
  assign cas_ap_to_act = tick(cas_close + span_rp);
  assign cas_to_bank = cas_issue.ap ? cas_ap_to_act : cas_to_pre;

  // A RD or WR only goes out once the counter of its own kind has run out, so that
  // counter is simply reloaded. The counter of the other kind may still be longer.
  span_t cas_to_group_rd_new;
  span_t cas_to_sc_rd_new;
  span_t cas_to_sc_wr_new;

  assign cas_to_group_rd_new = after_slot(cas_issue.slot, cas_is_rd ? span_ccd_l : span_wr_to_rd_l);
  assign cas_to_sc_rd_new = after_slot(cas_issue.slot, cas_is_rd ? span_ccd_s : span_wr_to_rd_s);
  assign cas_to_sc_wr_new = after_slot(cas_issue.slot, cas_is_rd ? span_rtw : span_ccd_s);

  assign cas_to_group_rd = cas_is_rd ? cas_to_group_rd_new : later(
      tick(span_t'(group_rd_q[cas_query_bg])), cas_to_group_rd_new
  );
  assign cas_to_group_wr = after_slot(cas_issue.slot, span_ccd_l);
  assign cas_to_sc_rd = cas_is_rd ? cas_to_sc_rd_new : later(
      tick(span_t'(sc_rd_q)), cas_to_sc_rd_new
  );
  assign cas_to_sc_wr = cas_is_rd ? later(
      tick(span_t'(sc_wr_q)), cas_to_sc_wr_new
  ) : cas_to_sc_wr_new;

  assign pre_to_act = after_slot(pre_issue.slot, span_rp);
  assign ref_to_any = after_slot(ref_issue.slot, ref_all_bank ? span_rfc_ab : span_rfc_sb);
  assign exit_to_any = after_slot(
      power_issue.slot, (power_issue.cmd == CMD_SRX) ? span_xs : span_xp
  );

  // Bank state
  logic [NumBanks-1:0] act_hit;
  logic [NumBanks-1:0] cas_hit;
  logic [NumBanks-1:0] ap_hit;
  logic [NumBanks-1:0] pre_hit;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam logic [BgW-1:0] Bg = BgW'(b / NumBa);
    localparam logic [BaW-1:0] Ba = BaW'(b % NumBa);

    logic pre_covers;

    always_comb begin
      unique case (pre_issue.cmd)
        CMD_PREA:  pre_covers = 1'b1;
        CMD_PRESB: pre_covers = (pre_issue.ba == Ba);
        default:   pre_covers = (pre_issue.bg == Bg) && (pre_issue.ba == Ba);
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
        bank_wait_q[b] <= '0;
        bank_cas_seen_q[b] <= 1'b0;
      end else begin
        bank_open_q[b] <= (bank_open_q[b] || act_hit[b]) && !pre_hit[b] && !ap_hit[b];

        // At most one of the three covers a bank in any cycle
        if (act_hit[b]) bank_wait_q[b] <= BankWaitW'(act_to_pre);
        else if (cas_hit[b]) bank_wait_q[b] <= BankWaitW'(cas_to_bank);
        else if (pre_hit[b]) bank_wait_q[b] <= BankWaitW'(pre_to_act);
        else bank_wait_q[b] <= BankWaitW'(tick(span_t'(bank_wait_q[b])));

        bank_cas_seen_q[b] <= (bank_cas_seen_q[b] || cas_hit[b]) && !act_hit[b];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bank_row_q[b] <= '0;
      else if (act_hit[b]) bank_row_q[b] <= act_issue.row;
    end
  end

  // Bank group counters
  for (genvar g = 0; g < NumBg; g++) begin : g_group
    logic act_in_group;
    logic cas_in_group;
    logic wr_in_group;

    assign act_in_group = act_issue.valid && (act_issue.bg == BgW'(g));
    assign cas_in_group = cas_issue.valid && (cas_issue.bg == BgW'(g));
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
        if (ref_issue.valid && (ref_all_bank || (ref_issue.ba == BaW'(a)))) begin
          rfc_q[a] <= RfcW'(ref_to_any);
        end else begin
          rfc_q[a] <= RfcW'(tick(span_t'(rfc_q[a])));
        end
      end

      exit_q <= ExitW'(exit_issued ? exit_to_any : tick(span_t'(exit_q)));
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
      if (power_issue.cmd == CMD_SRE) self_refresh_q <= 1'b1;
      if (power_issue.cmd == CMD_SRX) self_refresh_q <= 1'b0;
      if (power_issue.cmd == CMD_PDE) power_down_q <= 1'b1;
      if (power_issue.cmd == CMD_PDX) power_down_q <= 1'b0;
    end
  end

  logic awake;

  assign awake = !self_refresh_q && !power_down_q;

  // Bank summaries
  // Refresh, self-refresh and the all-bank or same-bank precharges wait until the
  // bank counters they cover are zero, which costs at most a cycle against an exact
  // slot.
  logic [NumBanks-1:0] bank_zero;
  logic [   NumBa-1:0] ba_idle;
  logic [   NumBa-1:0] ba_pre_idle;
  logic                all_idle;
  logic                all_pre_idle;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) bank_zero[b] = (bank_wait_q[b] == '0);
    for (int a = 0; a < NumBa; a++) begin
      ba_idle[a]     = 1'b1;
      ba_pre_idle[a] = 1'b1;
      for (int g = 0; g < NumBg; g++) begin
        ba_idle[a] &= bank_zero[g*NumBa+a] && !bank_open_q[g*NumBa+a];
        ba_pre_idle[a] &= bank_zero[g*NumBa+a];
      end
    end
    all_idle     = &ba_idle;
    all_pre_idle = &ba_pre_idle;
  end

  // Shared legal-slot masks
  slot_mask_t sc_act_legal;
  slot_mask_t sc_rd_legal;
  slot_mask_t sc_wr_legal;
  slot_mask_t exit_legal;
  slot_mask_t rfc_all_legal;
  slot_mask_t [NumBa-1:0] rfc_legal;

  always_comb begin
    // The fourth newest ACT bounds the next one
    sc_act_legal = legal_from(span_t'(sc_act_q)) & legal_from(span_t'(faw_q[FawDepth-1]));
    sc_rd_legal = legal_from(span_t'(sc_rd_q));
    sc_wr_legal = legal_from(span_t'(sc_wr_q));
    exit_legal = legal_from(span_t'(exit_q));
    rfc_all_legal = '1;
    for (int a = 0; a < NumBa; a++) begin
      rfc_legal[a] = legal_from(span_t'(rfc_q[a]));
      rfc_all_legal &= rfc_legal[a];
    end
  end

  // Packer queries
  // Each bank's counter as its slot offset and whether its cycles are zero, so
  // the lookups of the ACT and PRE picks select four bits instead of nine
  logic      [NumBanks-1:0] bank_this_cycle;
  slot_idx_t [NumBanks-1:0] bank_offset;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_this_cycle[b] = (bank_wait_q[b][BankWaitW-1:SlotIdxW] == '0);
      bank_offset[b]     = bank_wait_q[b][SlotIdxW-1:0];
    end
  end

  function automatic slot_mask_t offset_legal(logic this_cycle, slot_idx_t offset);
    slot_mask_t mask;
    for (int k = 0; k < SlotsPerCycle; k++) mask[k] = this_cycle && (offset <= slot_idx_t'(k));
    return mask;
  endfunction

  slot_mask_t act_bank_legal;
  slot_mask_t pre_bank_legal;
  slot_mask_t cas_bank_legal;

  always_comb begin
    act_bank_legal = bank_open_q[act_query_bank] ? '0 :
        offset_legal(bank_this_cycle[act_query_bank], bank_offset[act_query_bank]);
    pre_bank_legal = offset_legal(bank_this_cycle[pre_query_bank], bank_offset[pre_query_bank]);
    if (!cas_query_open) cas_bank_legal = '0;
    else if (cas_query_seen || (cas_query_wait <= rcd_margin)) cas_bank_legal = '1;
    else cas_bank_legal = legal_from(cas_query_wait - rcd_margin);
  end

  // Earliest slot of each kind
  slot_mask_t awake_legal;
  logic [3:0] act_earliest;
  logic [3:0] rd_earliest;
  logic [3:0] wr_earliest;
  logic [3:0] pre_earliest;
  logic [3:0] prea_earliest;
  logic [3:0] refab_earliest;
  logic [3:0] mode_earliest;
  logic [3:0] pde_earliest;
  logic [3:0] exit_earliest;
  logic [3:0] pre_presb_earliest;
  logic [3:0] maint_presb_earliest;
  logic [3:0] maint_refsb_earliest;

  always_comb begin
    awake_legal = exit_legal & {SlotsPerCycle{awake}};
    act_earliest = first_slot(
      act_bank_legal & legal_from(
        span_t'(group_act_q[act_query_bg])) & sc_act_legal & rfc_legal[act_query_ba] & awake_legal
    );
    rd_earliest = first_slot(
        cas_bank_legal & legal_from(span_t'(group_rd_q[cas_query_bg])) & sc_rd_legal & awake_legal);
    wr_earliest = first_slot(
        cas_bank_legal & legal_from(span_t'(group_wr_q[cas_query_bg])) & sc_wr_legal & awake_legal);
    pre_earliest = first_slot(pre_bank_legal & rfc_legal[pre_query_ba] & awake_legal);
    prea_earliest = first_slot({SlotsPerCycle{all_pre_idle}} & rfc_all_legal & awake_legal);
    refab_earliest = first_slot({SlotsPerCycle{all_idle}} & rfc_all_legal & awake_legal);
    mode_earliest = first_slot(rfc_all_legal & awake_legal);
    pde_earliest = first_slot(awake_legal);
    exit_earliest = first_slot(exit_legal);
    pre_presb_earliest = first_slot({SlotsPerCycle{ba_pre_idle[pre_pick.ba]}} &
                                    rfc_legal[pre_pick.ba] & awake_legal);
    maint_presb_earliest = first_slot({SlotsPerCycle{ba_pre_idle[maint_pick.ba]}} &
                                      rfc_legal[maint_pick.ba] & awake_legal);
    maint_refsb_earliest = first_slot({SlotsPerCycle{ba_idle[maint_pick.ba]}} &
                                      rfc_legal[maint_pick.ba] & awake_legal);
  end

  localparam logic [3:0] NoSlot = 4'(SlotsPerCycle);

  always_comb begin
    unique case (cas_pick.cmd)
      CMD_RD:  timing_pack_earliest_s3[PICK_CAS] = rd_earliest;
      CMD_WR:  timing_pack_earliest_s3[PICK_CAS] = wr_earliest;
      default: timing_pack_earliest_s3[PICK_CAS] = NoSlot;
    endcase

    timing_pack_earliest_s3[PICK_ACT] = (act_pick.cmd == CMD_ACT) ? act_earliest : NoSlot;

    unique case (pre_pick.cmd)
      CMD_PRE:   timing_pack_earliest_s3[PICK_PRE] = pre_earliest;
      CMD_PREA:  timing_pack_earliest_s3[PICK_PRE] = prea_earliest;
      CMD_PRESB: timing_pack_earliest_s3[PICK_PRE] = pre_presb_earliest;
      default:   timing_pack_earliest_s3[PICK_PRE] = NoSlot;
    endcase

    unique case (maint_pick.cmd)
      CMD_ACT: timing_pack_earliest_s3[PICK_MAINT] = act_own ? NoSlot : act_earliest;
      CMD_RD: timing_pack_earliest_s3[PICK_MAINT] = cas_own ? NoSlot : rd_earliest;
      CMD_WR: timing_pack_earliest_s3[PICK_MAINT] = cas_own ? NoSlot : wr_earliest;
      CMD_PRE: timing_pack_earliest_s3[PICK_MAINT] = pre_own ? NoSlot : pre_earliest;
      CMD_PREA: timing_pack_earliest_s3[PICK_MAINT] = prea_earliest;
      CMD_PRESB: timing_pack_earliest_s3[PICK_MAINT] = maint_presb_earliest;
      CMD_REFAB, CMD_RFMAB, CMD_SRE: timing_pack_earliest_s3[PICK_MAINT] = refab_earliest;
      CMD_REFSB, CMD_RFMSB: timing_pack_earliest_s3[PICK_MAINT] = maint_refsb_earliest;
      CMD_MRW, CMD_MPC: timing_pack_earliest_s3[PICK_MAINT] = mode_earliest;
      CMD_PDE: timing_pack_earliest_s3[PICK_MAINT] = pde_earliest;
      CMD_SRX, CMD_PDX: timing_pack_earliest_s3[PICK_MAINT] = exit_earliest;
      default: timing_pack_earliest_s3[PICK_MAINT] = NoSlot;
    endcase
  end

  // Scheduler readiness, at the last slot that still fits each command
  fit_t fit_act;
  fit_t fit_rd;
  fit_t fit_wr;
  fit_t fit_pre;
  fit_t fit_refab;
  fit_t fit_refsb;

  assign fit_act   = fit_of(cfg.occ[CMD_ACT]);
  assign fit_rd    = fit_of(cfg.occ[CMD_RD]);
  assign fit_wr    = fit_of(cfg.occ[CMD_WR]);
  assign fit_pre   = fit_of(cfg.occ[CMD_PRE]);
  assign fit_refab = fit_of(cfg.occ[CMD_REFAB]);
  assign fit_refsb = fit_of(cfg.occ[CMD_REFSB]);

  // The bank counters are compared once, at the earlier of the two last start
  // slots of the commands they gate. Readiness is a hint, and the packer places
  // a command that fits later than that.
  fit_t                 bank_wait_fit;
  fit_t                 bank_rcd_fit;
  span_t                bank_rcd_limit;
  logic  [NumBanks-1:0] bank_wait_ok;
  logic  [NumBanks-1:0] bank_rcd_ok;

  function automatic fit_t earlier_fit(fit_t a, fit_t b);
    return (!a.possible || (b.possible && (b.slot < a.slot))) ? a : b;
  endfunction

  assign bank_wait_fit  = earlier_fit(fit_act, fit_pre);
  assign bank_rcd_fit   = earlier_fit(fit_rd, fit_wr);
  assign bank_rcd_limit = rcd_margin + span_t'(bank_rcd_fit.slot);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_wait_ok[b] = bank_wait_fit.possible && bank_this_cycle[b] &&
          (bank_offset[b] <= bank_wait_fit.slot);
      bank_rcd_ok[b]  = bank_rcd_fit.possible &&
          (bank_cas_seen_q[b] || (span_t'(bank_wait_q[b]) <= bank_rcd_limit));
    end
  end

  logic [NumBg-1:0] group_act_ok;
  logic [NumBg-1:0] group_rd_ok;
  logic [NumBg-1:0] group_wr_ok;
  logic [NumBa-1:0] rfc_act_ok;
  logic [NumBa-1:0] rfc_pre_ok;
  logic [NumBa-1:0] rfc_refsb_ok;
  logic             rfc_refab_ok;
  logic             sc_act_ok;
  logic             sc_rd_ok;
  logic             sc_wr_ok;
  logic             exit_act_ok;
  logic             exit_rd_ok;
  logic             exit_wr_ok;
  logic             exit_pre_ok;
  logic             exit_refab_ok;
  logic             exit_refsb_ok;

  always_comb begin
    for (int g = 0; g < NumBg; g++) begin
      group_act_ok[g] = fits(span_t'(group_act_q[g]), fit_act);
      group_rd_ok[g]  = fits(span_t'(group_rd_q[g]), fit_rd);
      group_wr_ok[g]  = fits(span_t'(group_wr_q[g]), fit_wr);
    end
    rfc_refab_ok = 1'b1;
    for (int a = 0; a < NumBa; a++) begin
      rfc_act_ok[a]   = fits(span_t'(rfc_q[a]), fit_act);
      rfc_pre_ok[a]   = fits(span_t'(rfc_q[a]), fit_pre);
      rfc_refsb_ok[a] = fits(span_t'(rfc_q[a]), fit_refsb);
      rfc_refab_ok &= fits(span_t'(rfc_q[a]), fit_refab);
    end
    sc_act_ok = fits(span_t'(sc_act_q), fit_act) && fits(span_t'(faw_q[FawDepth-1]), fit_act);
    sc_rd_ok = fits(span_t'(sc_rd_q), fit_rd);
    sc_wr_ok = fits(span_t'(sc_wr_q), fit_wr);
    exit_act_ok = fits(span_t'(exit_q), fit_act);
    exit_rd_ok = fits(span_t'(exit_q), fit_rd);
    exit_wr_ok = fits(span_t'(exit_q), fit_wr);
    exit_pre_ok = fits(span_t'(exit_q), fit_pre);
    exit_refab_ok = fits(span_t'(exit_q), fit_refab);
    exit_refsb_ok = fits(span_t'(exit_q), fit_refsb);

    timing_sched_ready.open = bank_open_q;
    for (int b = 0; b < NumBanks; b++) begin
      logic [BgW-1:0] bg;
      logic [BaW-1:0] ba;
      bg = BgW'(b / NumBa);
      ba = BaW'(b % NumBa);
      timing_sched_ready.act_ok[b] = awake && !bank_open_q[b] && bank_wait_ok[b] &&
          group_act_ok[bg] && sc_act_ok && rfc_act_ok[ba] && exit_act_ok;
      timing_sched_ready.rd_ok[b] = awake && bank_open_q[b] && bank_rcd_ok[b] &&
          group_rd_ok[bg] && sc_rd_ok && exit_rd_ok;
      timing_sched_ready.wr_ok[b] = awake && bank_open_q[b] && bank_rcd_ok[b] &&
          group_wr_ok[bg] && sc_wr_ok && exit_wr_ok;
      timing_sched_ready.pre_ok[b] = awake && bank_wait_ok[b] && rfc_pre_ok[ba] && exit_pre_ok;
    end
    timing_sched_ready.refab_ok = awake && all_idle && rfc_refab_ok && exit_refab_ok;
    for (int a = 0; a < NumBa; a++) begin
      timing_sched_ready.refsb_ok[a] = awake && ba_idle[a] && rfc_refsb_ok[a] && exit_refsb_ok;
    end
  end

  assign timing_sched_open_row = bank_row_q;

endmodule
