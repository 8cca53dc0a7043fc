// Assertions of the timing engine
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_bank_timing_chk
  import cmb_pkg::*;
#(
    parameter int unsigned FawW      = 7,
    parameter int unsigned BankWaitW = 9
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input cmb_issue_t      [NumPicks-1:0]                    pack_issue_s3,
    input cmb_bank_ready_t                                   timing_sched_ready,
    input logic            [NumPicks-1:0][SlotsPerCycle-1:0] timing_pack_legal_s3,
    input logic            [NumBanks-1:0]                    bank_open_q,
    input logic            [NumBanks-1:0][    BankWaitW-1:0] bank_wait_now,
    input logic            [NumBanks-1:0]                    bank_zero_q,
    input logic            [         3:0][         FawW-1:0] faw_q,
    input logic                                              self_refresh_q,
    input logic                                              power_down_q,
    input logic            [   BankW-1:0]                    arb_timing_ins_bank_s1,
    input logic                                              arb_timing_ins_valid_s1,
    input logic            [    RowW-1:0]                    timing_sched_ins_row,
    // The tracker reads the bank timings only
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_timing_cfg_t                                   tim
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Placed commands by kind
  logic [NumPicks-1:0] is_act;
  logic [NumPicks-1:0] is_cas;
  logic [NumPicks-1:0] is_pre;
  logic [NumPicks-1:0] is_ref;
  logic [NumPicks-1:0] is_power;
  logic [NumPicks-1:0] is_all_bank;
  logic [NumPicks-1:0] is_exit;

  always_comb begin
    for (int i = 0; i < NumPicks; i++) begin
      cmb_cmd_e cmd;
      cmd = pack_issue_s3[i].cmd;
      is_act[i] = pack_issue_s3[i].valid && (cmd == CMD_ACT);
      is_cas[i] = pack_issue_s3[i].valid && ((cmd == CMD_RD) || (cmd == CMD_WR));
      is_pre[i]      = pack_issue_s3[i].valid &&
          ((cmd == CMD_PRE) || (cmd == CMD_PREA) || (cmd == CMD_PRESB));
      is_ref[i]      = pack_issue_s3[i].valid &&
          ((cmd == CMD_REFAB) || (cmd == CMD_REFSB) || (cmd == CMD_RFMAB) || (cmd == CMD_RFMSB));
      is_power[i]    = pack_issue_s3[i].valid &&
          ((cmd == CMD_SRE) || (cmd == CMD_SRX) || (cmd == CMD_PDE) || (cmd == CMD_PDX));
      is_all_bank[i] = pack_issue_s3[i].valid &&
          ((cmd == CMD_PREA) || (cmd == CMD_REFAB) || (cmd == CMD_RFMAB) || is_power[i]);
      is_exit[i] = pack_issue_s3[i].valid && ((cmd == CMD_SRX) || (cmd == CMD_PDX));
    end
  end

  // Registered zero flags of the bank waits
  for (genvar b = 0; b < NumBanks; b++) begin : g_zero
    a_bank_zero :
    assert property (@(posedge clk) disable iff (!rst_n) bank_zero_q[b] == (bank_wait_now[b] == '0));
  end

  // One command of each kind per cycle
  a_one_act :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(is_act));
  a_one_cas :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(is_cas));
  a_one_pre :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(is_pre));
  a_one_ref :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(is_ref));

  // An all-bank or power command shares its cycle with no bank command
  a_all_bank_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (is_all_bank != '0) |-> $onehot(
      is_act | is_cas | is_pre | is_ref | is_power
  ));

  // Open banks per bank index
  logic [NumBa-1:0] ba_open;

  always_comb begin
    ba_open = '0;
    for (int b = 0; b < NumBanks; b++) if (bank_open_q[b]) ba_open[b%NumBa] = 1'b1;
  end

  // Bank state of placed commands
  for (genvar i = 0; i < NumPicks; i++) begin : g_pick
    logic [BankW-1:0] bank;
    assign bank = {pack_issue_s3[i].bg, pack_issue_s3[i].ba};

    a_act_closed :
    assert property (@(posedge clk) disable iff (!rst_n) is_act[i] |-> !bank_open_q[bank]);
    a_cas_open :
    assert property (@(posedge clk) disable iff (!rst_n) is_cas[i] |-> bank_open_q[bank]);
    a_refab_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (is_ref[i] && (pack_issue_s3[i].cmd == CMD_REFAB)) |-> (bank_open_q == '0));
    a_refsb_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (is_ref[i] && ((pack_issue_s3[i].cmd == CMD_REFSB) || (pack_issue_s3[i].cmd == CMD_RFMSB)))
        |-> (ba_open[pack_issue_s3[i].ba] == 1'b0));
    a_sre_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (is_power[i] && (pack_issue_s3[i].cmd == CMD_SRE)) |-> (bank_open_q == '0));
    // A command that may start at a slot may also start at every later one
    for (genvar k = 0; k + 1 < SlotsPerCycle; k++) begin : g_slot
      a_legal_to_end :
      assert property (@(posedge clk) disable iff (!rst_n)
          timing_pack_legal_s3[i][k] |-> timing_pack_legal_s3[i][k+1]);
    end

    for (genvar j = i + 1; j < NumPicks; j++) begin : g_other
      a_banks_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          ((is_act[i] || is_cas[i] || (is_pre[i] && pack_issue_s3[i].cmd == CMD_PRE)) &&
           (is_act[j] || is_cas[j] || (is_pre[j] && pack_issue_s3[j].cmd == CMD_PRE)))
          |-> ({pack_issue_s3[i].bg, pack_issue_s3[i].ba} !=
               {pack_issue_s3[j].bg, pack_issue_s3[j].ba}));
    end
  end

  // Banks covered by this cycle's ACT, RD, WR, PRE, PREA and PRESB
  logic [NumBanks-1:0] covered_now;
  logic [NumBanks-1:0] covered_q;

  always_comb begin
    covered_now = '0;
    for (int i = 0; i < NumPicks; i++) begin
      if (is_act[i] || is_cas[i] || is_pre[i]) begin
        unique case (pack_issue_s3[i].cmd)
          CMD_PREA: covered_now = '1;
          CMD_PRESB: begin
            for (int g = 0; g < NumBg; g++) covered_now[{g[BgW-1:0], pack_issue_s3[i].ba}] = 1'b1;
          end
          default: covered_now[{pack_issue_s3[i].bg, pack_issue_s3[i].ba}] = 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) covered_q <= '0;
    else covered_q <= covered_now;
  end

  // No ACT, RD, WR or PRE to a bank that a command of the previous cycle covered
  for (genvar i = 0; i < NumPicks; i++) begin : g_rest
    a_bank_rest :
    assert property (@(posedge clk) disable iff (!rst_n)
        (is_act[i] || is_cas[i] || (is_pre[i] && (pack_issue_s3[i].cmd == CMD_PRE))) |->
        !covered_q[{pack_issue_s3[i].bg, pack_issue_s3[i].ba}]);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_ready_act_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_sched_ready.act_ok[b] |-> !bank_open_q[b]);
    a_ready_cas_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        (timing_sched_ready.rd_ok[b] || timing_sched_ready.wr_ok[b]) |-> bank_open_q[b]);
  end

  a_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) timing_sched_ready.open == bank_open_q);
  a_ready_pre_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      (timing_sched_ready.pre_ok != '0) |-> (!self_refresh_q && !power_down_q));

  for (genvar a = 0; a < NumBa; a++) begin : g_ba
    a_ready_refsb_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_sched_ready.refsb_ok[a] |-> !ba_open[a]);
  end

  a_ready_refab_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_sched_ready.refab_ok |-> (bank_open_q == '0));

  // Row of the last placed ACT of each bank
  logic [NumBanks-1:0][RowW-1:0] act_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_row_q <= '0;
    end else begin
      for (int i = 0; i < NumPicks; i++) begin
        if (is_act[i]) begin
          act_row_q[{pack_issue_s3[i].bg, pack_issue_s3[i].ba}] <= pack_issue_s3[i].row;
        end
      end
    end
  end

  // The row read for an insertion is the open row of its bank
  a_ins_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(arb_timing_ins_valid_s1) && bank_open_q[$past(arb_timing_ins_bank_s1)]) |->
      (timing_sched_ins_row == act_row_q[$past(arb_timing_ins_bank_s1)]));

  // The tFAW window stays ordered from newest to oldest
  for (genvar j = 0; j < 3; j++) begin : g_faw
    a_faw_order :
    assert property (@(posedge clk) disable iff (!rst_n) faw_q[j] >= faw_q[j+1]);
  end

  // Only an exit leaves self-refresh or power-down
  a_sleep_exit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (self_refresh_q || power_down_q) |->
      ((is_act | is_cas | is_pre | is_ref | (is_power & ~is_exit)) == '0));

  // Reference tracker: tCK from each bank's last ACT, PRE, RD and WR to the
  // first slot of this cycle (saturating), the last four ACTs, and the wait an
  // auto-precharge leaves before the next ACT
  localparam int unsigned SinceW = TckW + 3;
  localparam logic [SinceW-1:0] Saturated = '1;

  typedef logic [SinceW-1:0] since_t;
  typedef logic [SinceW+1:0] span_t;

  function automatic since_t age_since(since_t since);
    return (since > Saturated - since_t'(SlotsPerCycle)) ? Saturated :
        since + since_t'(SlotsPerCycle);
  endfunction

  function automatic since_t drain_span(span_t left);
    return (left > span_t'(SlotsPerCycle)) ? since_t'(left - span_t'(SlotsPerCycle)) : '0;
  endfunction

  since_t [NumBanks-1:0]               since_act_q;
  since_t [NumBanks-1:0]               since_pre_q;
  since_t [NumBanks-1:0]               since_rd_q;
  since_t [NumBanks-1:0]               since_wr_q;
  since_t [         3:0]               window_q;
  since_t [NumBanks-1:0]               ap_wait_q;
  since_t [   NumBa-1:0]               ref_wait_q;
  since_t                              exit_wait_q;
  since_t                              refsb_wait_q;
  logic   [   BaW-1:0]                 refsb_index_q;

  logic   [NumPicks-1:0]               ref_act;
  logic   [NumPicks-1:0]               ref_rd;
  logic   [NumPicks-1:0]               ref_wr;
  logic   [NumPicks-1:0][NumBanks-1:0] ref_pre;
  logic   [NumPicks-1:0][   BankW-1:0] ref_bank;

  always_comb begin
    for (int i = 0; i < NumPicks; i++) begin
      ref_act[i]  = pack_issue_s3[i].valid && pack_issue_s3[i].cmd == CMD_ACT;
      ref_rd[i]   = pack_issue_s3[i].valid && pack_issue_s3[i].cmd == CMD_RD;
      ref_wr[i]   = pack_issue_s3[i].valid && pack_issue_s3[i].cmd == CMD_WR;
      ref_bank[i] = {pack_issue_s3[i].bg, pack_issue_s3[i].ba};
      ref_pre[i]  = '0;
      if (pack_issue_s3[i].valid) begin
        unique case (pack_issue_s3[i].cmd)
          CMD_PRE:  ref_pre[i][ref_bank[i]] = 1'b1;
          CMD_PREA: ref_pre[i] = '1;
          CMD_PRESB: begin
            for (int g = 0; g < NumBg; g++) ref_pre[i][{g[BgW-1:0], pack_issue_s3[i].ba}] = 1'b1;
          end
          default:  ;
        endcase
      end
    end
  end

  span_t write_recovery;
  span_t write_to_read_l;
  span_t write_to_read_s;

  assign write_recovery  = span_t'(tim.cwl) + span_t'(BurstTck) + span_t'(tim.wr);
  assign write_to_read_l = span_t'(tim.cwl) + span_t'(BurstTck) + span_t'(tim.wtr_l);
  assign write_to_read_s = span_t'(tim.cwl) + span_t'(BurstTck) + span_t'(tim.wtr_s);

  // Elapsed tCK from the last command of a kind in bank b to this command's slot,
  // counting commands placed earlier in the same cycle
  function automatic span_t elapsed(since_t since, logic [NumPicks-1:0] same_kind_here, int slot);
    span_t value;
    value = span_t'(since) + span_t'(slot);
    for (int j = 0; j < NumPicks; j++) begin
      if (same_kind_here[j] && int'(pack_issue_s3[j].slot) < slot) begin
        value = span_t'(slot - int'(pack_issue_s3[j].slot));
      end
    end
    return value;
  endfunction

  logic ok_rcd, ok_rp, ok_ras, ok_rc, ok_rrd_l, ok_rrd_s, ok_ccd_l, ok_ccd_s;
  logic ok_wtr_l, ok_wtr_s, ok_rtw, ok_rtp, ok_wr, ok_faw, ok_ap;
  logic ok_rfc, ok_ref_rp, ok_exit, ok_refsbrd;

  always_comb begin
    {ok_rcd, ok_rp, ok_ras, ok_rc, ok_rrd_l, ok_rrd_s, ok_ccd_l, ok_ccd_s} = '1;
    {ok_wtr_l, ok_wtr_s, ok_rtw, ok_rtp, ok_wr, ok_faw, ok_ap} = '1;
    {ok_rfc, ok_ref_rp, ok_exit, ok_refsbrd} = '1;
    for (int i = 0; i < NumPicks; i++) begin
      int       slot;
      cmb_cmd_e cmd;
      logic     all_banks;
      slot = int'(pack_issue_s3[i].slot);
      cmd = pack_issue_s3[i].cmd;
      all_banks = (cmd == CMD_REFAB) || (cmd == CMD_RFMAB) || (cmd == CMD_SRE);

      // tXS or tXP holds every command, and a refresh holds ACT and refresh to its banks
      if (pack_issue_s3[i].valid && span_t'(exit_wait_q) > span_t'(slot)) ok_exit = 1'b0;
      for (int a = 0; a < NumBa; a++) begin
        logic covers;
        covers = (is_act[i] && int'(pack_issue_s3[i].ba) == a) ||
            (is_ref[i] && (all_banks || int'(pack_issue_s3[i].ba) == a));
        if (covers && span_t'(ref_wait_q[a]) > span_t'(slot)) ok_rfc = 1'b0;
      end

      // tREFSBRD from a same-bank refresh or RFM to any ACT, and to one of another index
      if (span_t'(refsb_wait_q) > span_t'(slot)) begin
        if (is_act[i]) ok_refsbrd = 1'b0;
        if (is_ref[i] && ((cmd == CMD_REFSB) || (cmd == CMD_RFMSB)) &&
            (pack_issue_s3[i].ba != refsb_index_q)) begin
          ok_refsbrd = 1'b0;
        end
      end

      // Refresh and self-refresh wait tRP after every precharge of their banks
      if (is_ref[i] || (is_power[i] && cmd == CMD_SRE)) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (all_banks || (b % NumBa) == int'(pack_issue_s3[i].ba)) begin
            if (span_t'(since_pre_q[b]) + span_t'(slot) < span_t'(tim.rp)) ok_ref_rp = 1'b0;
            if (span_t'(ap_wait_q[b]) > span_t'(slot)) ok_ref_rp = 1'b0;
          end
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        logic  [NumPicks-1:0] act_here;
        logic  [NumPicks-1:0] pre_here;
        logic  [NumPicks-1:0] rd_here;
        logic  [NumPicks-1:0] wr_here;
        logic                 same_bank;
        logic                 same_group;
        span_t                from_act;
        span_t                from_pre;
        span_t                from_rd;
        span_t                from_wr;
        for (int j = 0; j < NumPicks; j++) begin
          act_here[j] = ref_act[j] && int'(ref_bank[j]) == b;
          pre_here[j] = ref_pre[j][b];
          rd_here[j]  = ref_rd[j] && int'(ref_bank[j]) == b;
          wr_here[j]  = ref_wr[j] && int'(ref_bank[j]) == b;
        end
        same_bank  = int'(ref_bank[i]) == b;
        same_group = int'(pack_issue_s3[i].bg) == (b >> BaW);
        from_act   = elapsed(since_act_q[b], act_here, slot);
        from_pre   = elapsed(since_pre_q[b], pre_here, slot);
        from_rd    = elapsed(since_rd_q[b], rd_here, slot);
        from_wr    = elapsed(since_wr_q[b], wr_here, slot);

        if (ref_act[i]) begin
          if (same_bank && from_act < span_t'(tim.rc)) ok_rc = 1'b0;
          if (same_bank && from_pre < span_t'(tim.rp)) ok_rp = 1'b0;
          if (same_bank && span_t'(ap_wait_q[b]) > span_t'(slot)) ok_ap = 1'b0;
          if (!same_bank && same_group && from_act < span_t'(tim.rrd_l)) ok_rrd_l = 1'b0;
          if (!same_group && from_act < span_t'(tim.rrd_s)) ok_rrd_s = 1'b0;
        end
        if ((ref_rd[i] || ref_wr[i]) && same_bank && from_act < span_t'(tim.rcd)) ok_rcd = 1'b0;
        if (ref_rd[i]) begin
          if (same_group && from_rd < span_t'(tim.ccd_l)) ok_ccd_l = 1'b0;
          if (!same_group && from_rd < span_t'(tim.ccd_s)) ok_ccd_s = 1'b0;
          if (same_group && from_wr < write_to_read_l) ok_wtr_l = 1'b0;
          if (!same_group && from_wr < write_to_read_s) ok_wtr_s = 1'b0;
        end
        if (ref_wr[i]) begin
          if (same_group && from_wr < span_t'(tim.ccd_l)) ok_ccd_l = 1'b0;
          if (!same_group && from_wr < span_t'(tim.ccd_s)) ok_ccd_s = 1'b0;
          if (from_rd < span_t'(tim.rtw)) ok_rtw = 1'b0;
        end
        if (ref_pre[i][b]) begin
          if (from_act < span_t'(tim.ras)) ok_ras = 1'b0;
          if (from_rd < span_t'(tim.rtp)) ok_rtp = 1'b0;
          if (from_wr < write_recovery) ok_wr = 1'b0;
        end
      end
      if (ref_act[i] && span_t'(window_q[3]) + span_t'(slot) < span_t'(tim.faw)) ok_faw = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_act_q <= {NumBanks{Saturated}};
      since_pre_q <= {NumBanks{Saturated}};
      since_rd_q  <= {NumBanks{Saturated}};
      since_wr_q  <= {NumBanks{Saturated}};
      window_q    <= {4{Saturated}};
      ap_wait_q   <= '0;
      ref_wait_q  <= '0;
      exit_wait_q <= '0;
      refsb_wait_q <= '0;
      refsb_index_q <= '0;
    end else begin
      for (int a = 0; a < NumBa; a++) ref_wait_q[a] <= drain_span(span_t'(ref_wait_q[a]));
      exit_wait_q <= drain_span(span_t'(exit_wait_q));
      refsb_wait_q <= drain_span(span_t'(refsb_wait_q));
      for (int b = 0; b < NumBanks; b++) begin
        since_act_q[b] <= age_since(since_act_q[b]);
        since_pre_q[b] <= age_since(since_pre_q[b]);
        since_rd_q[b]  <= age_since(since_rd_q[b]);
        since_wr_q[b]  <= age_since(since_wr_q[b]);
        ap_wait_q[b]   <= drain_span(span_t'(ap_wait_q[b]));
      end
      window_q <= {
        age_since(window_q[3]),
        age_since(window_q[2]),
        age_since(window_q[1]),
        age_since(window_q[0])
      };
      for (int i = 0; i < NumPicks; i++) begin
        since_t after;
        after = since_t'(SlotsPerCycle) - since_t'(pack_issue_s3[i].slot);
        if (ref_act[i]) begin
          since_act_q[ref_bank[i]] <= after;
          window_q <= {
            age_since(window_q[2]), age_since(window_q[1]), age_since(window_q[0]), after
          };
        end
        if (pack_issue_s3[i].valid) begin
          unique case (pack_issue_s3[i].cmd)
            CMD_REFAB, CMD_RFMAB: begin
              for (int a = 0; a < NumBa; a++) begin
                ref_wait_q[a] <= drain_span(span_t'(pack_issue_s3[i].slot) + span_t'(tim.rfc_ab));
              end
            end
            CMD_REFSB, CMD_RFMSB: begin
              ref_wait_q[pack_issue_s3[i].ba] <=
                  drain_span(span_t'(pack_issue_s3[i].slot) + span_t'(tim.rfc_sb));
              refsb_wait_q <= drain_span(span_t'(pack_issue_s3[i].slot) + span_t'(tim.refsbrd));
              refsb_index_q <= pack_issue_s3[i].ba;
            end
            CMD_SRX: exit_wait_q <= drain_span(span_t'(pack_issue_s3[i].slot) + span_t'(tim.xs));
            CMD_PDX: exit_wait_q <= drain_span(span_t'(pack_issue_s3[i].slot) + span_t'(tim.xp));
            default: ;
          endcase
        end
        if (ref_rd[i]) since_rd_q[ref_bank[i]] <= after;
        if (ref_wr[i]) since_wr_q[ref_bank[i]] <= after;
        for (int b = 0; b < NumBanks; b++) if (ref_pre[i][b]) since_pre_q[b] <= after;

        // Auto-precharge closes the bank at the later of its CAS recovery and tRAS
        if ((ref_rd[i] || ref_wr[i]) && pack_issue_s3[i].ap) begin
          span_t close_at;
          span_t ras_left;
          close_at = span_t'(pack_issue_s3[i].slot) +
              (ref_rd[i] ? span_t'(tim.rtp) : write_recovery);
          ras_left = (span_t'(since_act_q[ref_bank[i]]) < span_t'(tim.ras)) ?
              span_t'(tim.ras) - span_t'(since_act_q[ref_bank[i]]) : '0;
          if (ras_left > close_at) close_at = ras_left;
          close_at = close_at + span_t'(tim.rp);
          if (close_at < span_t'(ap_wait_q[ref_bank[i]]))
            close_at = span_t'(ap_wait_q[ref_bank[i]]);
          ap_wait_q[ref_bank[i]] <= drain_span(close_at);
        end
      end
    end
  end

  a_trcd :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rcd);
  a_trp :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rp);
  a_tras :
  assert property (@(posedge clk) disable iff (!rst_n) ok_ras);
  a_trc :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rc);
  a_trrd_l :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rrd_l);
  a_trrd_s :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rrd_s);
  a_tccd_l :
  assert property (@(posedge clk) disable iff (!rst_n) ok_ccd_l);
  a_tccd_s :
  assert property (@(posedge clk) disable iff (!rst_n) ok_ccd_s);
  a_twtr_l :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wtr_l);
  a_twtr_s :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wtr_s);
  a_trtw :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rtw);
  a_trtp :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rtp);
  a_twr :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wr);
  a_tfaw :
  assert property (@(posedge clk) disable iff (!rst_n) ok_faw);
  a_auto_precharge :
  assert property (@(posedge clk) disable iff (!rst_n) ok_ap);
  a_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rfc);
  a_ref_trp :
  assert property (@(posedge clk) disable iff (!rst_n) ok_ref_rp);
  a_txs_txp :
  assert property (@(posedge clk) disable iff (!rst_n) ok_exit);
  a_trefsbrd :
  assert property (@(posedge clk) disable iff (!rst_n) ok_refsbrd);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind cmb_bank_timing cmb_bank_timing_chk #(
    .FawW     (FawW),
    .BankWaitW(BankWaitW)
) u_bank_timing_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pack_issue_s3       (pack_issue_s3),
    .timing_sched_ready  (timing_sched_ready),
    .timing_pack_legal_s3(timing_pack_legal_s3),
    .bank_open_q         (bank_open_q),
    .bank_wait_now       (bank_wait_now),
    .bank_zero_q         (bank_zero_q),
    .faw_q               (faw_q),
    .self_refresh_q      (self_refresh_q),
    .power_down_q        (power_down_q),
    .arb_timing_ins_bank_s1 (arb_timing_ins_bank_s1),
    .arb_timing_ins_valid_s1(arb_timing_ins_valid_s1),
    .timing_sched_ins_row   (timing_sched_ins_row),
    .tim                 (cfg.tim)
);
