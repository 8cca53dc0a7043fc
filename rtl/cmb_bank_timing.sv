// Bank state and DRAM timing of one subchannel. Every constraint is kept as the
// number of tCK left until the next command of its kind may start, measured from
// the start of the current cycle, so it drops by eight per cycle and a value below
// eight is the earliest slot. The scheduler and the packer get their answers from
// thermometer masks of the registered counters, and the counters take the exact
// slots the packer placed at the end of the cycle.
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

  localparam int unsigned NumBa = 1 << BaW;
  localparam int unsigned FawDepth = 4;

  // Wide enough for CWL + 8 + tWR + tRP plus a slot offset
  localparam int unsigned WaitW = TckW + 2;

  typedef logic [WaitW-1:0] wait_t;
  typedef logic [SlotsPerCycle-1:0] slot_mask_t;

  function automatic wait_t drain(wait_t left);
    return (left > wait_t'(SlotsPerCycle)) ? left - wait_t'(SlotsPerCycle) : '0;
  endfunction

  function automatic wait_t after_slot(logic [SlotIdxW-1:0] slot, wait_t span);
    return drain(span + wait_t'(slot));
  endfunction

  function automatic wait_t later(wait_t a, wait_t b);
    return (a > b) ? a : b;
  endfunction

  // Bit k set when the constraint allows a command at slot k
  function automatic slot_mask_t legal_from(wait_t left);
    slot_mask_t mask;
    for (int k = 0; k < SlotsPerCycle; k++) mask[k] = (left <= wait_t'(k));
    return mask;
  endfunction

  function automatic logic [3:0] first_slot(slot_mask_t mask);
    logic [3:0] slot;
    slot = 4'(SlotsPerCycle);
    for (int k = SlotsPerCycle - 1; k >= 0; k--) if (mask[k]) slot = 4'(k);
    return slot;
  endfunction

  // Legal at a slot that leaves room for the whole command
  function automatic logic fits(slot_mask_t mask, logic [OccW-1:0] occ);
    logic [OccW-1:0] slots;
    slots = (occ == '0) ? OccW'(1) : occ;
    if (slots > OccW'(SlotsPerCycle)) return 1'b0;
    return mask[SlotsPerCycle-int'(slots)];
  endfunction

  // Spans in tCK
  wait_t span_rcd;
  wait_t span_rp;
  wait_t span_ras;
  wait_t span_rc;
  wait_t span_rrd_s;
  wait_t span_rrd_l;
  wait_t span_ccd_s;
  wait_t span_ccd_l;
  wait_t span_faw;
  wait_t span_rtp;
  wait_t span_rtw;
  wait_t span_rfc_ab;
  wait_t span_rfc_sb;
  wait_t span_xs;
  wait_t span_xp;
  wait_t span_wr_recovery;
  wait_t span_wr_to_rd_l;
  wait_t span_wr_to_rd_s;
  wait_t span_rd_ap;
  wait_t span_wr_ap;

  assign span_rcd = wait_t'(cfg.tim.rcd);
  assign span_rp = wait_t'(cfg.tim.rp);
  assign span_ras = wait_t'(cfg.tim.ras);
  assign span_rc = wait_t'(cfg.tim.rc);
  assign span_rrd_s = wait_t'(cfg.tim.rrd_s);
  assign span_rrd_l = wait_t'(cfg.tim.rrd_l);
  assign span_ccd_s = wait_t'(cfg.tim.ccd_s);
  assign span_ccd_l = wait_t'(cfg.tim.ccd_l);
  assign span_faw = wait_t'(cfg.tim.faw);
  assign span_rtp = wait_t'(cfg.tim.rtp);
  assign span_rtw = wait_t'(cfg.tim.rtw);
  assign span_rfc_ab = wait_t'(cfg.tim.rfc_ab);
  assign span_rfc_sb = wait_t'(cfg.tim.rfc_sb);
  assign span_xs = wait_t'(cfg.tim.xs);
  assign span_xp = wait_t'(cfg.tim.xp);
  assign span_wr_recovery = wait_t'(cfg.tim.cwl) + wait_t'(BurstTck) + wait_t'(cfg.tim.wr);
  assign span_wr_to_rd_l = wait_t'(cfg.tim.cwl) + wait_t'(BurstTck) + wait_t'(cfg.tim.wtr_l);
  assign span_wr_to_rd_s = wait_t'(cfg.tim.cwl) + wait_t'(BurstTck) + wait_t'(cfg.tim.wtr_s);
  assign span_rd_ap = span_rtp + span_rp;
  assign span_wr_ap = span_wr_recovery + span_rp;

  // Registered state
  logic       [NumBanks-1:0]           bank_open_q;
  logic       [NumBanks-1:0][RowW-1:0] bank_row_q;
  wait_t      [NumBanks-1:0]           bank_act_wait_q;
  wait_t      [NumBanks-1:0]           bank_cas_wait_q;
  wait_t      [NumBanks-1:0]           bank_pre_wait_q;
  wait_t      [   NumBg-1:0]           group_act_wait_q;
  wait_t      [   NumBg-1:0]           group_rd_wait_q;
  wait_t      [   NumBg-1:0]           group_wr_wait_q;
  wait_t                               sc_act_wait_q;
  wait_t                               sc_rd_wait_q;
  wait_t                               sc_wr_wait_q;
  wait_t      [FawDepth-1:0]           faw_wait_q;
  wait_t      [   NumBa-1:0]           rfc_wait_q;
  wait_t                               exit_wait_q;
  logic                                self_refresh_q;
  logic                                power_down_q;

  // Placed commands by kind
  // The packer places at most one command of each kind per cycle and never two
  // commands covering one bank, so each counter below has one source. Each kind
  // reads only some fields of its command.
  /* verilator lint_off UNUSEDSIGNAL */
  cmb_issue_t                          act_issue;
  cmb_issue_t                          cas_issue;
  cmb_issue_t                          pre_issue;
  cmb_issue_t                          ref_issue;
  cmb_issue_t                          power_issue;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    act_issue   = '0;
    cas_issue   = '0;
    pre_issue   = '0;
    ref_issue   = '0;
    power_issue = '0;
    for (int i = 0; i < NumPicks; i++) begin
      if (pack_issue_s3[i].valid) begin
        unique case (pack_issue_s3[i].cmd)
          CMD_ACT: act_issue = pack_issue_s3[i];
          CMD_RD, CMD_WR: cas_issue = pack_issue_s3[i];
          CMD_PRE, CMD_PREA, CMD_PRESB: pre_issue = pack_issue_s3[i];
          CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB: ref_issue = pack_issue_s3[i];
          CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX: power_issue = pack_issue_s3[i];
          default: ;
        endcase
      end
    end
  end

  logic [BankW-1:0] act_bank;
  logic [BankW-1:0] cas_bank;
  logic [BankW-1:0] pre_bank;
  logic             cas_is_rd;
  logic             ref_all_bank;

  assign act_bank     = {act_issue.bg, act_issue.ba};
  assign cas_bank     = {cas_issue.bg, cas_issue.ba};
  assign pre_bank     = {pre_issue.bg, pre_issue.ba};
  assign cas_is_rd    = (cas_issue.cmd == CMD_RD);
  assign ref_all_bank = (ref_issue.cmd == CMD_REFAB) || (ref_issue.cmd == CMD_RFMAB);

  // New constraints from this cycle's commands
  wait_t act_to_act_bank;
  wait_t act_to_cas;
  wait_t act_to_pre;
  wait_t act_to_act_group;
  wait_t act_to_act_sc;
  wait_t act_to_faw;
  wait_t cas_to_pre;
  wait_t cas_to_rd_group;
  wait_t cas_to_wr_group;
  wait_t cas_to_rd_sc;
  wait_t cas_to_wr_sc;
  wait_t cas_ap_to_act;
  wait_t pre_to_act;
  wait_t ref_to_any;
  wait_t exit_to_any;

  assign act_to_act_bank = after_slot(act_issue.slot, span_rc);
  assign act_to_cas = after_slot(act_issue.slot, span_rcd);
  assign act_to_pre = after_slot(act_issue.slot, span_ras);
  assign act_to_act_group = after_slot(act_issue.slot, span_rrd_l);
  assign act_to_act_sc = after_slot(act_issue.slot, span_rrd_s);
  assign act_to_faw = after_slot(act_issue.slot, span_faw);

  assign cas_to_pre = after_slot(cas_issue.slot, cas_is_rd ? span_rtp : span_wr_recovery);
  assign cas_to_rd_group = after_slot(cas_issue.slot, cas_is_rd ? span_ccd_l : span_wr_to_rd_l);
  assign cas_to_wr_group = cas_is_rd ? '0 : after_slot(cas_issue.slot, span_ccd_l);
  assign cas_to_rd_sc = after_slot(cas_issue.slot, cas_is_rd ? span_ccd_s : span_wr_to_rd_s);
  assign cas_to_wr_sc = after_slot(cas_issue.slot, cas_is_rd ? span_rtw : span_ccd_s);

  // Auto-precharge happens at the later of the CAS recovery and the bank's own
  // PRE constraint (tRAS), and the next ACT waits tRP after it. The second term
  // reads the registered PRE counter, so its adder is off the slot path.
  assign cas_ap_to_act = later(
      after_slot(
          cas_issue.slot, cas_is_rd ? span_rd_ap : span_wr_ap
      ),
      drain(
          bank_pre_wait_q[cas_bank] + span_rp)
  );

  assign pre_to_act = after_slot(pre_issue.slot, span_rp);
  assign ref_to_any = after_slot(ref_issue.slot, ref_all_bank ? span_rfc_ab : span_rfc_sb);
  assign exit_to_any = after_slot(
      power_issue.slot, (power_issue.cmd == CMD_SRX) ? span_xs : span_xp
  );

  // Bank counters
  logic  [NumBanks-1:0] act_hit;
  logic  [NumBanks-1:0] cas_hit;
  logic  [NumBanks-1:0] ap_hit;
  logic  [NumBanks-1:0] pre_hit;
  logic  [NumBanks-1:0] bank_open_d;
  wait_t [NumBanks-1:0] bank_act_wait_d;
  wait_t [NumBanks-1:0] bank_cas_wait_d;
  wait_t [NumBanks-1:0] bank_pre_wait_d;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      act_hit[b] = act_issue.valid && (act_bank == BankW'(b));
      cas_hit[b] = cas_issue.valid && (cas_bank == BankW'(b));
      ap_hit[b]  = cas_hit[b] && cas_issue.ap;
      unique case (pre_issue.cmd)
        CMD_PREA:  pre_hit[b] = pre_issue.valid;
        CMD_PRESB: pre_hit[b] = pre_issue.valid && (pre_issue.ba == BaW'(b));
        default:   pre_hit[b] = pre_issue.valid && (pre_bank == BankW'(b));
      endcase

      bank_open_d[b] = (bank_open_q[b] || act_hit[b]) && !pre_hit[b] && !ap_hit[b];

      if (act_hit[b]) bank_act_wait_d[b] = act_to_act_bank;
      else if (pre_hit[b]) bank_act_wait_d[b] = pre_to_act;
      else if (ap_hit[b]) bank_act_wait_d[b] = cas_ap_to_act;
      else bank_act_wait_d[b] = '0;
      bank_act_wait_d[b] = later(drain(bank_act_wait_q[b]), bank_act_wait_d[b]);

      // An ACT only follows tRC after the previous one, so its tRCD never has
      // to be merged with an older value.
      bank_cas_wait_d[b] = act_hit[b] ? act_to_cas : drain(bank_cas_wait_q[b]);

      if (act_hit[b]) bank_pre_wait_d[b] = act_to_pre;
      else if (cas_hit[b]) bank_pre_wait_d[b] = cas_to_pre;
      else bank_pre_wait_d[b] = '0;
      bank_pre_wait_d[b] = later(drain(bank_pre_wait_q[b]), bank_pre_wait_d[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q     <= '0;
      bank_act_wait_q <= '0;
      bank_cas_wait_q <= '0;
      bank_pre_wait_q <= '0;
    end else begin
      bank_open_q     <= bank_open_d;
      bank_act_wait_q <= bank_act_wait_d;
      bank_cas_wait_q <= bank_cas_wait_d;
      bank_pre_wait_q <= bank_pre_wait_d;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_row
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bank_row_q[b] <= '0;
      else if (act_hit[b]) bank_row_q[b] <= act_issue.row;
    end
  end

  // Bank group counters
  wait_t [NumBg-1:0] group_act_wait_d;
  wait_t [NumBg-1:0] group_rd_wait_d;
  wait_t [NumBg-1:0] group_wr_wait_d;

  always_comb begin
    for (int g = 0; g < NumBg; g++) begin
      logic act_in_group;
      logic cas_in_group;
      act_in_group = act_issue.valid && (act_issue.bg == BgW'(g));
      cas_in_group = cas_issue.valid && (cas_issue.bg == BgW'(g));
      group_act_wait_d[g] = later(drain(group_act_wait_q[g]), act_in_group ? act_to_act_group : '0);
      group_rd_wait_d[g] = later(drain(group_rd_wait_q[g]), cas_in_group ? cas_to_rd_group : '0);
      group_wr_wait_d[g] = later(drain(group_wr_wait_q[g]), cas_in_group ? cas_to_wr_group : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_act_wait_q <= '0;
      group_rd_wait_q  <= '0;
      group_wr_wait_q  <= '0;
    end else begin
      group_act_wait_q <= group_act_wait_d;
      group_rd_wait_q  <= group_rd_wait_d;
      group_wr_wait_q  <= group_wr_wait_d;
    end
  end

  // Subchannel counters
  wait_t [FawDepth-1:0] faw_wait_d;
  wait_t [   NumBa-1:0] rfc_wait_d;

  always_comb begin
    for (int j = 0; j < FawDepth; j++) faw_wait_d[j] = drain(faw_wait_q[j]);
    if (act_issue.valid) begin
      faw_wait_d[0] = act_to_faw;
      for (int j = 1; j < FawDepth; j++) faw_wait_d[j] = drain(faw_wait_q[j-1]);
    end

    for (int a = 0; a < NumBa; a++) begin
      logic ref_covers;
      ref_covers = ref_issue.valid && (ref_all_bank || (ref_issue.ba == BaW'(a)));
      rfc_wait_d[a] = later(drain(rfc_wait_q[a]), ref_covers ? ref_to_any : '0);
    end
  end

  logic exit_issued;
  assign exit_issued = power_issue.valid &&
                       ((power_issue.cmd == CMD_SRX) || (power_issue.cmd == CMD_PDX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_act_wait_q <= '0;
      sc_rd_wait_q  <= '0;
      sc_wr_wait_q  <= '0;
      faw_wait_q    <= '0;
      rfc_wait_q    <= '0;
      exit_wait_q   <= '0;
    end else begin
      sc_act_wait_q <= later(drain(sc_act_wait_q), act_issue.valid ? act_to_act_sc : '0);
      sc_rd_wait_q  <= later(drain(sc_rd_wait_q), cas_issue.valid ? cas_to_rd_sc : '0);
      sc_wr_wait_q  <= later(drain(sc_wr_wait_q), cas_issue.valid ? cas_to_wr_sc : '0);
      faw_wait_q    <= faw_wait_d;
      rfc_wait_q    <= rfc_wait_d;
      exit_wait_q   <= later(drain(exit_wait_q), exit_issued ? exit_to_any : '0);
    end
  end

  // Power state
  // Only the matching exit is legal in self-refresh or power-down. An exit
  // from a state we do not know about is sent anyway, because the device
  // treats it as NOPs (reset recovery relies on it).
  logic self_refresh_en;
  logic power_down_en;

  assign self_refresh_en = power_issue.valid &&
                           ((power_issue.cmd == CMD_SRE) || (power_issue.cmd == CMD_SRX));
  assign power_down_en = power_issue.valid &&
                         ((power_issue.cmd == CMD_PDE) || (power_issue.cmd == CMD_PDX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) self_refresh_q <= 1'b0;
    else if (self_refresh_en) self_refresh_q <= (power_issue.cmd == CMD_SRE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) power_down_q <= 1'b0;
    else if (power_down_en) power_down_q <= (power_issue.cmd == CMD_PDE);
  end

  // Legal-slot masks from registered state
  slot_mask_t [NumBanks-1:0] bank_act_legal;
  slot_mask_t [NumBanks-1:0] bank_cas_legal;
  slot_mask_t [NumBanks-1:0] bank_pre_legal;
  slot_mask_t [   NumBg-1:0] group_act_legal;
  slot_mask_t [   NumBg-1:0] group_rd_legal;
  slot_mask_t [   NumBg-1:0] group_wr_legal;
  slot_mask_t [   NumBa-1:0] rfc_legal;
  slot_mask_t [   NumBa-1:0] ba_act_legal;
  slot_mask_t [   NumBa-1:0] ba_pre_legal;
  logic       [   NumBa-1:0] ba_closed;
  slot_mask_t                sc_act_legal;
  slot_mask_t                sc_rd_legal;
  slot_mask_t                sc_wr_legal;
  slot_mask_t                exit_legal;
  slot_mask_t                all_act_legal;
  slot_mask_t                all_pre_legal;
  slot_mask_t                all_rfc_legal;
  logic                      all_closed;
  logic                      awake;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_act_legal[b] = legal_from(bank_act_wait_q[b]);
      bank_cas_legal[b] = legal_from(bank_cas_wait_q[b]);
      bank_pre_legal[b] = legal_from(bank_pre_wait_q[b]);
    end
    for (int g = 0; g < NumBg; g++) begin
      group_act_legal[g] = legal_from(group_act_wait_q[g]);
      group_rd_legal[g]  = legal_from(group_rd_wait_q[g]);
      group_wr_legal[g]  = legal_from(group_wr_wait_q[g]);
    end
    for (int a = 0; a < NumBa; a++) begin
      rfc_legal[a]    = legal_from(rfc_wait_q[a]);
      ba_act_legal[a] = '1;
      ba_pre_legal[a] = '1;
      ba_closed[a]    = 1'b1;
      for (int g = 0; g < NumBg; g++) begin
        ba_act_legal[a] &= bank_act_legal[g*NumBa+a];
        ba_pre_legal[a] &= bank_pre_legal[g*NumBa+a];
        ba_closed[a] &= !bank_open_q[g*NumBa+a];
      end
    end

    // The fourth newest ACT bounds the next one
    sc_act_legal  = legal_from(sc_act_wait_q) & legal_from(faw_wait_q[FawDepth-1]);
    sc_rd_legal   = legal_from(sc_rd_wait_q);
    sc_wr_legal   = legal_from(sc_wr_wait_q);
    exit_legal    = legal_from(exit_wait_q);
    all_act_legal = '1;
    all_pre_legal = '1;
    all_rfc_legal = '1;
    for (int a = 0; a < NumBa; a++) begin
      all_act_legal &= ba_act_legal[a];
      all_pre_legal &= ba_pre_legal[a];
      all_rfc_legal &= rfc_legal[a];
    end
    all_closed = &ba_closed;
    awake      = !self_refresh_q && !power_down_q;
  end

  // Packer queries
  always_comb begin
    for (int i = 0; i < NumPicks; i++) begin
      // The query reads the command and bank only
      /* verilator lint_off UNUSEDSIGNAL */
      cmb_slot_t              query;
      /* verilator lint_on UNUSEDSIGNAL */
      logic       [BankW-1:0] bank;
      slot_mask_t             mask;
      query = pack_timing_query_s3[i];
      bank  = {query.bg, query.ba};
      unique case (query.cmd)
        CMD_ACT:
        mask = bank_act_legal[bank] & group_act_legal[query.bg] & sc_act_legal &
            rfc_legal[query.ba] & exit_legal & {SlotsPerCycle{awake && !bank_open_q[bank]}};
        CMD_RD:
        mask = bank_cas_legal[bank] & group_rd_legal[query.bg] & sc_rd_legal & exit_legal &
            {SlotsPerCycle{awake && bank_open_q[bank]}};
        CMD_WR:
        mask = bank_cas_legal[bank] & group_wr_legal[query.bg] & sc_wr_legal & exit_legal &
            {SlotsPerCycle{awake && bank_open_q[bank]}};
        CMD_PRE:
        mask = bank_pre_legal[bank] & rfc_legal[query.ba] & exit_legal & {SlotsPerCycle{awake}};
        CMD_PREA: mask = all_pre_legal & all_rfc_legal & exit_legal & {SlotsPerCycle{awake}};
        CMD_PRESB:
        mask = ba_pre_legal[query.ba] & rfc_legal[query.ba] & exit_legal & {SlotsPerCycle{awake}};
        CMD_REFAB, CMD_RFMAB, CMD_SRE:
        mask = all_act_legal & all_rfc_legal & exit_legal & {SlotsPerCycle{awake && all_closed}};
        CMD_REFSB, CMD_RFMSB:
        mask = ba_act_legal[query.ba] & rfc_legal[query.ba] & exit_legal &
            {SlotsPerCycle{awake && ba_closed[query.ba]}};
        CMD_MRW, CMD_MPC: mask = all_rfc_legal & exit_legal & {SlotsPerCycle{awake}};
        CMD_PDE: mask = exit_legal & {SlotsPerCycle{awake}};
        CMD_SRX, CMD_PDX: mask = exit_legal;
        default: mask = '0;
      endcase
      timing_pack_earliest_s3[i] = first_slot(mask);
    end
  end

  // Scheduler hints
  logic [OccW-1:0] occ_act;
  logic [OccW-1:0] occ_rd;
  logic [OccW-1:0] occ_wr;
  logic [OccW-1:0] occ_pre;
  logic [OccW-1:0] occ_refab;

  assign occ_act   = cfg.occ[CMD_ACT];
  assign occ_rd    = cfg.occ[CMD_RD];
  assign occ_wr    = cfg.occ[CMD_WR];
  assign occ_pre   = cfg.occ[CMD_PRE];
  assign occ_refab = cfg.occ[CMD_REFAB];

  logic [NumBg-1:0] group_act_ok;
  logic [NumBg-1:0] group_rd_ok;
  logic [NumBg-1:0] group_wr_ok;
  logic [NumBa-1:0] rfc_act_ok;
  logic [NumBa-1:0] rfc_pre_ok;
  logic             sc_act_ok;
  logic             sc_rd_ok;
  logic             sc_wr_ok;
  logic             exit_act_ok;
  logic             exit_rd_ok;
  logic             exit_wr_ok;
  logic             exit_pre_ok;

  always_comb begin
    for (int g = 0; g < NumBg; g++) begin
      group_act_ok[g] = fits(group_act_legal[g], occ_act);
      group_rd_ok[g]  = fits(group_rd_legal[g], occ_rd);
      group_wr_ok[g]  = fits(group_wr_legal[g], occ_wr);
    end
    for (int a = 0; a < NumBa; a++) begin
      rfc_act_ok[a] = fits(rfc_legal[a], occ_act);
      rfc_pre_ok[a] = fits(rfc_legal[a], occ_pre);
    end
    sc_act_ok   = fits(sc_act_legal, occ_act);
    sc_rd_ok    = fits(sc_rd_legal, occ_rd);
    sc_wr_ok    = fits(sc_wr_legal, occ_wr);
    exit_act_ok = fits(exit_legal, occ_act);
    exit_rd_ok  = fits(exit_legal, occ_rd);
    exit_wr_ok  = fits(exit_legal, occ_wr);
    exit_pre_ok = fits(exit_legal, occ_pre);

    timing_sched_ready.open = bank_open_q;
    for (int b = 0; b < NumBanks; b++) begin
      logic [BgW-1:0] bg;
      logic [BaW-1:0] ba;
      bg = BgW'(b / NumBa);
      ba = BaW'(b % NumBa);
      timing_sched_ready.act_ok[b] = awake && !bank_open_q[b] && fits(bank_act_legal[b], occ_act) &&
          group_act_ok[bg] && sc_act_ok && rfc_act_ok[ba] && exit_act_ok;
      timing_sched_ready.rd_ok[b] = awake && bank_open_q[b] && fits(bank_cas_legal[b], occ_rd) &&
          group_rd_ok[bg] && sc_rd_ok && exit_rd_ok;
      timing_sched_ready.wr_ok[b] = awake && bank_open_q[b] && fits(bank_cas_legal[b], occ_wr) &&
          group_wr_ok[bg] && sc_wr_ok && exit_wr_ok;
      timing_sched_ready.pre_ok[b] = awake && fits(bank_pre_legal[b], occ_pre) && rfc_pre_ok[ba] &&
          exit_pre_ok;
    end
    timing_sched_ready.refab_ok = awake && all_closed &&
        fits(all_act_legal & all_rfc_legal & exit_legal, occ_refab);
  end

  assign timing_sched_open_row = bank_row_q;

endmodule
