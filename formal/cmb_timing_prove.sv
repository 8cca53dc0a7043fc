// Formal harness of the timing engine and slot packer against a reference tracker
module cmb_timing_prove
  import cmb_pkg::*;
#(
    parameter bit          FreeTiming = 1'b0,
    parameter int unsigned MaxTck     = 15
) (
    input logic clk,

    input logic            [NumPicks-1:0] pick_valid,
    input logic            [NumPicks-1:0] pick_held,
    input logic            [NumPicks-1:0] pick_bg,
    input logic            [NumPicks-1:0] pick_ba,
    input logic            [NumPicks-1:0] pick_ap,
    input logic                           cas_write,
    input logic            [         3:0] maint_op,
    input logic                           maint_index,
    input cmb_timing_cfg_t                tim_in,
    input logic            [         1:0] occ_in    [4]
);

  localparam int unsigned Banks = 4;
  localparam int unsigned SinceW = 7;
  localparam logic [SinceW-1:0] Saturated = '1;

  typedef logic [SinceW-1:0] since_t;
  typedef logic [SinceW+1:0] span_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Occupancies, and the timings when FreeTiming is set, are chosen at reset and held
  cmb_timing_cfg_t tim_q;
  logic [1:0] occ_q[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tim_q <= tim_in;
      occ_q <= occ_in;
    end
  end

  always_comb begin
    if (FreeTiming) begin
      assume (tim_q.rcd <= TckW'(MaxTck));
      assume (tim_q.rp <= TckW'(MaxTck));
      assume (tim_q.ras <= TckW'(MaxTck));
      assume (tim_q.rc <= TckW'(MaxTck));
      assume (tim_q.rrd_s <= TckW'(MaxTck));
      assume (tim_q.rrd_l <= TckW'(MaxTck));
      assume (tim_q.ccd_s <= TckW'(MaxTck));
      assume (tim_q.ccd_l <= TckW'(MaxTck));
      assume (tim_q.wtr_s <= TckW'(MaxTck));
      assume (tim_q.wtr_l <= TckW'(MaxTck));
      assume (tim_q.faw <= TckW'(MaxTck));
      assume (tim_q.rtp <= TckW'(MaxTck));
      assume (tim_q.wr <= TckW'(MaxTck));
      assume (tim_q.rtw <= TckW'(MaxTck));
      assume (tim_q.cwl <= TckW'(MaxTck));
      assume (tim_q.rfc_ab <= TckW'(MaxTck));
      assume (tim_q.rfc_sb <= TckW'(MaxTck));
      assume (tim_q.xs <= TckW'(MaxTck));
      assume (tim_q.xp <= TckW'(MaxTck));
      assume (tim_q.refsbrd <= TimRefSbRdW'(MaxTck));
    end
  end

  // Fixed set: every value differs, so each rule can be the binding one. One
  // ACT per cycle already spaces five ACTs by 32 tCK, so tFAW is set above that.
  function automatic cmb_timing_cfg_t fixed_timing();
    cmb_timing_cfg_t t;
    t       = '0;
    t.rcd   = TckW'(10);
    t.rp    = TckW'(9);
    t.ras   = TckW'(20);
    t.rc    = TckW'(29);
    t.rrd_s = TckW'(4);
    t.rrd_l = TckW'(6);
    t.ccd_s = TckW'(8);
    t.ccd_l = TckW'(11);
    t.wtr_s = TckW'(2);
    t.wtr_l = TckW'(5);
    t.faw   = TckW'(36);
    t.rtp   = TckW'(7);
    t.wr    = TckW'(12);
    t.rtw   = TckW'(14);
    t.cwl   = TckW'(6);
    t.rfc_ab = TckW'(21);
    t.rfc_sb = TckW'(15);
    t.xs    = TckW'(17);
    t.xp    = TckW'(3);
    t.refsbrd = TimRefSbRdW'(13);
    return t;
  endfunction

  cmb_timing_cfg_t tim;

  assign tim = FreeTiming ? tim_q : fixed_timing();

  cmb_cfg_t cfg;

  always_comb begin
    cfg               = '0;
    cfg.tim           = tim;
    cfg.occ[CMD_RD]   = OccW'(occ_q[0]);
    cfg.occ[CMD_WR]   = OccW'(occ_q[0]);
    cfg.occ[CMD_ACT]  = OccW'(occ_q[1]);
    cfg.occ[CMD_PRE]  = OccW'(occ_q[2]);
    for (int c = int'(CMD_PREA); c < NumCmdCodes; c++) cfg.occ[c] = OccW'(occ_q[3]);
  end

  // Free picks over two bank groups of two banks: RD or WR, ACT and PRE, each held
  // or empty and valid or cleared late. The maintenance pick carries a refresh,
  // RFM, PREA, PRESB or power command, or a list ACT, RD, WR or PRE while the pick
  // of that kind is empty, as the scheduler gives them.
  function automatic cmb_cmd_e maint_cmd_of(logic [3:0] op);
    unique case (op)
      4'd1: return CMD_REFAB;
      4'd2: return CMD_REFSB;
      4'd3: return CMD_RFMAB;
      4'd4: return CMD_RFMSB;
      4'd5: return CMD_PREA;
      4'd6: return CMD_PRESB;
      4'd7: return CMD_SRE;
      4'd8: return CMD_SRX;
      4'd9: return CMD_PDE;
      4'd10: return CMD_PDX;
      4'd11: return CMD_ACT;
      4'd12: return CMD_RD;
      4'd13: return CMD_WR;
      4'd14: return CMD_PRE;
      default: return CMD_NOP;
    endcase
  endfunction

  cmb_cmd_e maint_cmd;
  cmb_slot_t [NumPicks-1:0] pick;

  assign maint_cmd = maint_cmd_of(maint_op);

  always_comb begin
    pick = '0;
    for (int p = 0; p < NumPicks; p++) begin
      if (pick_held[p]) begin
        pick[p].valid = pick_valid[p];
        pick[p].bg    = BgW'(pick_bg[p]);
        pick[p].ba    = BaW'(pick_ba[p]);
      end
    end
    if (pick_held[PICK_CAS]) begin
      pick[PICK_CAS].cmd = cas_write ? CMD_WR : CMD_RD;
      pick[PICK_CAS].ap  = pick_ap[PICK_CAS];
    end
    if (pick_held[PICK_ACT]) pick[PICK_ACT].cmd = CMD_ACT;
    if (pick_held[PICK_PRE]) pick[PICK_PRE].cmd = CMD_PRE;
    if (pick_held[PICK_MAINT] && maint_cmd != CMD_NOP) begin
      pick[PICK_MAINT].cmd = maint_cmd;
      pick[PICK_MAINT].ap  = pick_ap[PICK_MAINT] && (maint_cmd == CMD_RD || maint_cmd == CMD_WR);
      if (maint_cmd inside {CMD_REFSB, CMD_RFMSB, CMD_PRESB}) begin
        pick[PICK_MAINT].bg = '0;
        pick[PICK_MAINT].ba = BaW'(maint_index);
      end else if (!(maint_cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE})) begin
        pick[PICK_MAINT].bg = '0;
        pick[PICK_MAINT].ba = '0;
      end
    end else begin
      pick[PICK_MAINT] = '0;
    end
  end

  // A bank command on the maintenance pick comes only while its own pick is empty
  always_comb begin
    if (maint_cmd == CMD_ACT) assume (!pick_held[PICK_ACT]);
    if (maint_cmd == CMD_RD || maint_cmd == CMD_WR) assume (!pick_held[PICK_CAS]);
    if (maint_cmd inside {CMD_PRE, CMD_PREA, CMD_PRESB}) assume (!pick_held[PICK_PRE]);
  end

  logic            [NumPicks-1:0][SlotsPerCycle-1:0] legal;
  cmb_issue_t      [NumPicks-1:0]                    issue;
  cmb_slot_vec_t                                     phy_slot;
  cmb_bank_ready_t                                   ready;

  cmb_slot_packer u_packer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .sched_pack_pick_s3  (pick),
      .timing_pack_legal_s3(legal),
      .pack_issue_s3       (issue),
      .phy_slot_q          (phy_slot)
  );

  cmb_bank_timing u_timing (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .pack_issue_s3        (issue),
      .timing_sched_ready   (ready),
      .arb_timing_ins_bank_s1 ('0),
      .arb_timing_ins_valid_s1(1'b0),
      .timing_sched_ins_row   (),
      .sched_timing_pick_s3 (pick),
      .timing_pack_legal_s3 (legal),
      .timing_regs_quiet    ()
  );

  // Reference tracker: tCK from each bank's last ACT, PRE, RD and WR to the
  // first slot of this cycle, saturating, plus the ACT window and the wait an
  // auto-precharge leaves before the next ACT.
  since_t [Banks-1:0] since_act_q;
  since_t [Banks-1:0] since_pre_q;
  since_t [Banks-1:0] since_rd_q;
  since_t [Banks-1:0] since_wr_q;
  since_t [      3:0] window_q;
  since_t [Banks-1:0] ap_wait_q;

  // Open banks, the tRFC left per bank index, tREFSBRD after the last same-bank
  // refresh or RFM, the tXS or tXP left, and the power state
  logic   [Banks-1:0] open_q;
  since_t [NumBa-1:0] ref_wait_q;
  since_t             refsb_wait_q;
  logic   [  BaW-1:0] refsb_index_q;
  since_t             exit_wait_q;
  logic               sleep_sr_q;
  logic               sleep_pd_q;

  function automatic since_t age(since_t since);
    return (since > Saturated - since_t'(SlotsPerCycle)) ? Saturated : since + since_t'(SlotsPerCycle);
  endfunction

  function automatic since_t drain(span_t left);
    return (left > span_t'(SlotsPerCycle)) ? since_t'(left - span_t'(SlotsPerCycle)) : '0;
  endfunction

  // Placed commands
  logic [NumPicks-1:0]               is_act;
  logic [NumPicks-1:0]               is_rd;
  logic [NumPicks-1:0]               is_wr;
  logic [NumPicks-1:0][   Banks-1:0] pre_banks;
  logic [NumPicks-1:0][         1:0] bank;
  logic [NumPicks-1:0][SlotIdxW-1:0] slot;

  always_comb begin
    for (int i = 0; i < NumPicks; i++) begin
      is_act[i] = issue[i].valid && issue[i].cmd == CMD_ACT;
      is_rd[i] = issue[i].valid && issue[i].cmd == CMD_RD;
      is_wr[i] = issue[i].valid && issue[i].cmd == CMD_WR;
      bank[i] = {issue[i].bg[0], issue[i].ba[0]};
      slot[i] = issue[i].slot;
      pre_banks[i] = '0;
      if (issue[i].valid && issue[i].cmd == CMD_PREA) pre_banks[i] = '1;
      if (issue[i].valid && issue[i].cmd == CMD_PRE) pre_banks[i][bank[i]] = 1'b1;
      if (issue[i].valid && issue[i].cmd == CMD_PRESB) begin
        pre_banks[i][{1'b0, issue[i].ba[0]}] = 1'b1;
        pre_banks[i][{1'b1, issue[i].ba[0]}] = 1'b1;
      end
    end
  end

  // Placed maintenance commands and the banks of the four that they cover
  logic [NumPicks-1:0]            is_ref;
  logic [NumPicks-1:0]            is_refsb;
  logic [NumPicks-1:0]            is_sre;
  logic [NumPicks-1:0][Banks-1:0] ref_banks;

  always_comb begin
    for (int i = 0; i < NumPicks; i++) begin
      is_ref[i] = issue[i].valid && (issue[i].cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB});
      is_refsb[i] = issue[i].valid && (issue[i].cmd inside {CMD_REFSB, CMD_RFMSB});
      is_sre[i] = issue[i].valid && issue[i].cmd == CMD_SRE;
      ref_banks[i] = '0;
      if (is_ref[i] || is_sre[i]) ref_banks[i] = '1;
      if (is_refsb[i]) begin
        ref_banks[i] = '0;
        if (issue[i].ba < 2) begin
          ref_banks[i][{1'b0, issue[i].ba[0]}] = 1'b1;
          ref_banks[i][{1'b1, issue[i].ba[0]}] = 1'b1;
        end
      end
    end
  end

  // Elapsed tCK from the last command of a kind in bank b to slot k
  localparam int unsigned KindAct = 0;
  localparam int unsigned KindPre = 1;
  localparam int unsigned KindRd = 2;
  localparam int unsigned KindWr = 3;

  span_t [3:0][Banks-1:0][SlotsPerCycle-1:0] elapsed;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int k = 0; k < SlotsPerCycle; k++) begin
        elapsed[KindAct][b][k] = span_t'(since_act_q[b]) + span_t'(k);
        elapsed[KindPre][b][k] = span_t'(since_pre_q[b]) + span_t'(k);
        elapsed[KindRd][b][k]  = span_t'(since_rd_q[b]) + span_t'(k);
        elapsed[KindWr][b][k]  = span_t'(since_wr_q[b]) + span_t'(k);
        for (int j = 0; j < NumPicks; j++) begin
          if (int'(slot[j]) < k) begin
            if (is_act[j] && int'(bank[j]) == b)
              elapsed[KindAct][b][k] = span_t'(k - int'(slot[j]));
            if (pre_banks[j][b]) elapsed[KindPre][b][k] = span_t'(k - int'(slot[j]));
            if (is_rd[j] && int'(bank[j]) == b) elapsed[KindRd][b][k] = span_t'(k - int'(slot[j]));
            if (is_wr[j] && int'(bank[j]) == b) elapsed[KindWr][b][k] = span_t'(k - int'(slot[j]));
          end
        end
      end
    end
  end

  span_t write_recovery;
  span_t write_to_read_l;
  span_t write_to_read_s;

  assign write_recovery  = span_t'(tim.cwl) + span_t'(BurstTck) + span_t'(tim.wr);
  assign write_to_read_l = span_t'(tim.cwl) + span_t'(BurstTck) + span_t'(tim.wtr_l);
  assign write_to_read_s = span_t'(tim.cwl) + span_t'(BurstTck) + span_t'(tim.wtr_s);

  // Checks of every placed command
  logic ok_rcd, ok_rp, ok_ras, ok_rc, ok_rrd_l, ok_rrd_s, ok_ccd_l, ok_ccd_s;
  logic ok_wtr_l, ok_wtr_s, ok_rtw, ok_rtp, ok_wr, ok_faw, ok_ap;

  always_comb begin
    {ok_rcd, ok_rp, ok_ras, ok_rc, ok_rrd_l, ok_rrd_s, ok_ccd_l, ok_ccd_s} = '1;
    {ok_wtr_l, ok_wtr_s, ok_rtw, ok_rtp, ok_wr, ok_faw, ok_ap} = '1;
    for (int i = 0; i < NumPicks; i++) begin
      int k;
      k = int'(slot[i]);
      for (int b = 0; b < Banks; b++) begin
        logic same_bank;
        logic same_group;
        same_bank  = int'(bank[i]) == b;
        same_group = bank[i][1] == 1'(b >> 1);

        if (is_act[i]) begin
          if (same_bank && elapsed[KindAct][b][k] < span_t'(tim.rc)) ok_rc = 1'b0;
          if (same_bank && elapsed[KindPre][b][k] < span_t'(tim.rp)) ok_rp = 1'b0;
          if (same_bank && span_t'(ap_wait_q[b]) > span_t'(k)) ok_ap = 1'b0;
          if (!same_bank && same_group && elapsed[KindAct][b][k] < span_t'(tim.rrd_l))
            ok_rrd_l = 1'b0;
          if (!same_group && elapsed[KindAct][b][k] < span_t'(tim.rrd_s)) ok_rrd_s = 1'b0;
        end

        if (is_rd[i] || is_wr[i]) begin
          if (same_bank && elapsed[KindAct][b][k] < span_t'(tim.rcd)) ok_rcd = 1'b0;
        end

        if (is_rd[i]) begin
          if (same_group && elapsed[KindRd][b][k] < span_t'(tim.ccd_l)) ok_ccd_l = 1'b0;
          if (!same_group && elapsed[KindRd][b][k] < span_t'(tim.ccd_s)) ok_ccd_s = 1'b0;
          if (same_group && elapsed[KindWr][b][k] < write_to_read_l) ok_wtr_l = 1'b0;
          if (!same_group && elapsed[KindWr][b][k] < write_to_read_s) ok_wtr_s = 1'b0;
        end

        if (is_wr[i]) begin
          if (same_group && elapsed[KindWr][b][k] < span_t'(tim.ccd_l)) ok_ccd_l = 1'b0;
          if (!same_group && elapsed[KindWr][b][k] < span_t'(tim.ccd_s)) ok_ccd_s = 1'b0;
          if (elapsed[KindRd][b][k] < span_t'(tim.rtw)) ok_rtw = 1'b0;
        end

        if (pre_banks[i][b]) begin
          if (elapsed[KindAct][b][k] < span_t'(tim.ras)) ok_ras = 1'b0;
          if (elapsed[KindRd][b][k] < span_t'(tim.rtp)) ok_rtp = 1'b0;
          if (elapsed[KindWr][b][k] < write_recovery) ok_wr = 1'b0;
        end
      end

      // Five ACTs span at least tFAW
      if (is_act[i] && span_t'(window_q[3]) + span_t'(k) < span_t'(tim.faw)) ok_faw = 1'b0;
    end
  end

  // Maintenance rules
  logic ok_ref_closed, ok_ref_rp, ok_rfc, ok_refsbrd, ok_exit, ok_sleep;

  always_comb begin
    {ok_ref_closed, ok_ref_rp, ok_rfc, ok_refsbrd, ok_exit, ok_sleep} = '1;
    for (int i = 0; i < NumPicks; i++) begin
      int k;
      k = int'(slot[i]);

      // Refresh, RFM and SRE find their banks closed, tRP after the last precharge
      for (int b = 0; b < Banks; b++) begin
        if (ref_banks[i][b]) begin
          if (open_q[b]) ok_ref_closed = 1'b0;
          if (elapsed[KindPre][b][k] < span_t'(tim.rp)) ok_ref_rp = 1'b0;
          if (span_t'(ap_wait_q[b]) > span_t'(k)) ok_ref_rp = 1'b0;
        end
      end

      // tRFC holds ACT, PRE and refresh of the indices a refresh covered
      for (int a = 0; a < NumBa; a++) begin
        logic covers;
        covers = (is_act[i] && int'(issue[i].ba) == a) || (is_ref[i] &&
            (!is_refsb[i] || int'(issue[i].ba) == a));
        for (int b = 0; b < Banks; b++) if (pre_banks[i][b] && (b % 2) == a) covers = 1'b1;
        if (covers && span_t'(ref_wait_q[a]) > span_t'(k)) ok_rfc = 1'b0;
      end

      // tREFSBRD holds every ACT and a same-bank refresh of another index, also
      // after one placed earlier in this cycle
      if (is_act[i] || (is_refsb[i] && issue[i].ba != refsb_index_q)) begin
        if (span_t'(refsb_wait_q) > span_t'(k)) ok_refsbrd = 1'b0;
      end
      for (int j = 0; j < NumPicks; j++) begin
        if (is_refsb[j] && int'(slot[j]) < k && is_act[i] &&
            span_t'(k - int'(slot[j])) < span_t'(tim.refsbrd)) begin
          ok_refsbrd = 1'b0;
        end
      end

      // tXS or tXP holds every command, and only an exit leaves a power state
      if (issue[i].valid && span_t'(exit_wait_q) > span_t'(k)) ok_exit = 1'b0;
      if (issue[i].valid && (sleep_sr_q || sleep_pd_q) &&
          !(issue[i].cmd inside {CMD_SRX, CMD_PDX})) begin
        ok_sleep = 1'b0;
      end
    end
  end

  // The auto-precharge wait never exceeds CAS recovery plus tRP, which keeps
  // k-induction from starting in a wait that could not have been reached
  logic  ap_bound_ok;
  span_t ap_limit;

  always_comb begin
    ap_limit = span_t'(SlotsPerCycle - 1) +
        ((span_t'(tim.rtp) > write_recovery) ? span_t'(tim.rtp) : write_recovery);
    if (span_t'(tim.ras) > ap_limit) ap_limit = span_t'(tim.ras);
    ap_limit = ap_limit + span_t'(tim.rp) - span_t'(SlotsPerCycle);
    ap_bound_ok = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      if (span_t'(ap_wait_q[b]) > ap_limit) ap_bound_ok = 1'b0;
    end
  end

  // The maintenance waits never exceed their spans
  logic maint_bound_ok;

  always_comb begin
    maint_bound_ok = (span_t'(refsb_wait_q) <= span_t'(tim.refsbrd)) &&
        (span_t'(exit_wait_q) <= ((span_t'(tim.xs) > span_t'(tim.xp)) ? span_t'(tim.xs) :
                                  span_t'(tim.xp)));
    for (int a = 0; a < NumBa; a++) begin
      if (span_t'(ref_wait_q[a]) > ((span_t'(tim.rfc_ab) > span_t'(tim.rfc_sb)) ?
                                    span_t'(tim.rfc_ab) : span_t'(tim.rfc_sb))) begin
        maint_bound_ok = 1'b0;
      end
    end
  end

  // Tracker update at the end of the cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_act_q <= {Banks{Saturated}};
      since_pre_q <= {Banks{Saturated}};
      since_rd_q  <= {Banks{Saturated}};
      since_wr_q  <= {Banks{Saturated}};
      window_q    <= {4{Saturated}};
      ap_wait_q   <= '0;
      open_q      <= '0;
      ref_wait_q  <= '0;
      refsb_wait_q <= '0;
      refsb_index_q <= '0;
      exit_wait_q <= '0;
      sleep_sr_q  <= 1'b0;
      sleep_pd_q  <= 1'b0;
    end else begin
      for (int a = 0; a < NumBa; a++) ref_wait_q[a] <= drain(span_t'(ref_wait_q[a]));
      refsb_wait_q <= drain(span_t'(refsb_wait_q));
      exit_wait_q  <= drain(span_t'(exit_wait_q));
      for (int b = 0; b < Banks; b++) begin
        since_act_q[b] <= age(since_act_q[b]);
        since_pre_q[b] <= age(since_pre_q[b]);
        since_rd_q[b]  <= age(since_rd_q[b]);
        since_wr_q[b]  <= age(since_wr_q[b]);
        ap_wait_q[b]   <= drain(span_t'(ap_wait_q[b]));
      end
      window_q <= {age(window_q[3]), age(window_q[2]), age(window_q[1]), age(window_q[0])};
      for (int i = 0; i < NumPicks; i++) begin
        since_t after;
        after = since_t'(SlotsPerCycle) - since_t'(slot[i]);
        if (is_act[i]) begin
          since_act_q[bank[i]] <= after;
          window_q <= {age(window_q[2]), age(window_q[1]), age(window_q[0]), after};
        end
        if (is_act[i]) open_q[bank[i]] <= 1'b1;
        for (int b = 0; b < Banks; b++) if (pre_banks[i][b]) open_q[b] <= 1'b0;
        if ((is_rd[i] || is_wr[i]) && issue[i].ap) open_q[bank[i]] <= 1'b0;
        if (is_ref[i]) begin
          for (int a = 0; a < NumBa; a++) begin
            if (!is_refsb[i]) ref_wait_q[a] <= drain(span_t'(slot[i]) + span_t'(tim.rfc_ab));
          end
          if (is_refsb[i]) begin
            ref_wait_q[issue[i].ba] <= drain(span_t'(slot[i]) + span_t'(tim.rfc_sb));
            refsb_wait_q <= drain(span_t'(slot[i]) + span_t'(tim.refsbrd));
            refsb_index_q <= issue[i].ba;
          end
        end
        if (issue[i].valid) begin
          unique case (issue[i].cmd)
            CMD_SRE: sleep_sr_q <= 1'b1;
            CMD_PDE: sleep_pd_q <= 1'b1;
            CMD_SRX: begin
              sleep_sr_q  <= 1'b0;
              exit_wait_q <= drain(span_t'(slot[i]) + span_t'(tim.xs));
            end
            CMD_PDX: begin
              sleep_pd_q  <= 1'b0;
              exit_wait_q <= drain(span_t'(slot[i]) + span_t'(tim.xp));
            end
            default: ;
          endcase
        end
        if (is_rd[i]) since_rd_q[bank[i]] <= after;
        if (is_wr[i]) since_wr_q[bank[i]] <= after;
        for (int b = 0; b < Banks; b++) if (pre_banks[i][b]) since_pre_q[b] <= after;

        // Auto-precharge closes the bank at the later of its CAS recovery and tRAS
        if ((is_rd[i] || is_wr[i]) && issue[i].ap) begin
          span_t close_at;
          span_t ras_left;
          close_at = span_t'(slot[i]) + (is_rd[i] ? span_t'(tim.rtp) : write_recovery);
          ras_left = (span_t'(since_act_q[bank[i]]) < span_t'(tim.ras)) ?
              span_t'(tim.ras) - span_t'(since_act_q[bank[i]]) : '0;
          if (ras_left > close_at) close_at = ras_left;
          close_at = close_at + span_t'(tim.rp);
          if (close_at < span_t'(ap_wait_q[bank[i]])) close_at = span_t'(ap_wait_q[bank[i]]);
          ap_wait_q[bank[i]] <= drain(close_at);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_trcd : assert (ok_rcd);
      a_trp : assert (ok_rp);
      a_tras : assert (ok_ras);
      a_trc : assert (ok_rc);
      a_trrd_l : assert (ok_rrd_l);
      a_trrd_s : assert (ok_rrd_s);
      a_tccd_l : assert (ok_ccd_l);
      a_tccd_s : assert (ok_ccd_s);
      a_twtr_l : assert (ok_wtr_l);
      a_twtr_s : assert (ok_wtr_s);
      a_trtw : assert (ok_rtw);
      a_trtp : assert (ok_rtp);
      a_twr : assert (ok_wr);
      a_tfaw : assert (ok_faw);
      a_auto_precharge : assert (ok_ap);
      a_tracker_bound : assert (ap_bound_ok);
      a_ref_closed : assert (ok_ref_closed);
      a_ref_trp : assert (ok_ref_rp);
      a_trfc : assert (ok_rfc);
      a_trefsbrd : assert (ok_refsbrd);
      a_txs_txp : assert (ok_exit);
      a_sleep : assert (ok_sleep);
      // The engine's bank and power state is the tracker's, which k-induction
      // cannot find out by itself from a state where no command is placed
      a_open_state : assert (open_q == {ready.open[5], ready.open[4], ready.open[1], ready.open[0]});
      a_sleep_state : assert ((sleep_sr_q == u_timing.self_refresh_q) &&
                              (sleep_pd_q == u_timing.power_down_q));
      a_maint_bound : assert (maint_bound_ok);
    end
  end

endmodule
