// Assertions of the refresh and row-hammer manager
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_refresh_rh_chk
  import cmb_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic         [   RefDebtW-1:0]               ref_postpone,
    input logic         [   RefDebtW-1:0]               ref_pullin,
    input logic         [   RhCountW-1:0]               rh_block_thresh,
    input logic         [   RhCountW-1:0]               rh_rfm_thresh,
    input logic                                         init_ref_hold,
    input cmb_issue_t   [   NumPicks-1:0]               pack_issue_s3,
    input cmb_ref_req_t                                 ref_sched_req,
    input logic         [   RefDebtW-1:0]               ref_regs_debt,
    input logic                                         ref_init_sr_ok,
    input logic signed  [     RefDebtW:0]               debt_q,
    input logic                                         ref_paid,
    input logic                                         interval_expired,
    input logic                                         credit_drop,
    input logic                                         self_refresh_q,
    input logic                                         refsb_issued,
    input logic         [        BaW-1:0]               refsb_ba,
    input logic                                         act_issued,
    input logic         [      BankW-1:0]               act_bank,
    input logic         [   (1<<BaW)-1:0]               round_done_q,
    input logic         [        BaW-1:0]               round_next,
    input logic         [   NumBanks-1:0][RhCountW-1:0] count_q,
    input logic         [   NumBanks-1:0]               act_hit,
    input logic         [   NumBanks-1:0]               rfm_reach,
    input logic         [   NumBanks-1:0]               rfm_want,
    input logic                                         maint_valid,
    input logic                                         settling,
    input logic         [   (1<<BaW)-1:0]               idx_owed,
    input logic                                         update_act,
    input logic                                         update_step,
    input logic         [        BaW-1:0]               update_ba,
    input logic         [      BankW-1:0]               update_bank,
    input logic                                         dram_reset_n,
    input logic                                         seed_q,
    input logic                                         clamp_q,
    input logic                                         seed_step,
    input logic                                         clamp_step,
    input logic         [   RhCountW-1:0]               unit_raw,
    input logic         [   RhCountW-1:0]               unit_count,
    input logic                                         rh_rfm_same_bank,
    input logic         [    TimRasW-1:0]               tim_ras,
    input logic         [    TimRtpW-1:0]               tim_rtp,
    input logic         [     TimWrW-1:0]               tim_wr,
    input logic         [    TimCwlW-1:0]               tim_cwl,
    input logic         [     TimRpW-1:0]               tim_rp,
    input logic         [  TimRfcAbW-1:0]               tim_rfc_ab,
    input logic         [  TimRfcSbW-1:0]               tim_rfc_sb,
    input logic         [TimRefSbRdW-1:0]               tim_refsbrd
);

  logic signed [RefDebtW:0] debt_limit;
  logic signed [RefDebtW:0] debt_floor;

  assign debt_limit = {1'b0, ref_postpone};
  assign debt_floor = -{1'b0, ref_pullin};

  // Refresh debt
  // Only a hold (the command list) can take the debt past its limit, and it
  // never grows there without one
  a_debt_limit :
  assert property (@(posedge clk) disable iff (!rst_n) (debt_q > debt_limit) |-> ($past(
      init_ref_hold
  ) || (debt_q <= $past(
      debt_q
  ))));
  // A credited refresh never pulls in past the floor. The floor may be raised
  // by firmware above a debt that is already lower, which is not a fault.
  a_debt_floor :
  assert property (@(posedge clk) disable iff (!rst_n) (debt_q < $past(
      debt_q
  )) |-> (debt_q >= debt_floor));

  a_urgent_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_sched_req.urgent |-> ref_sched_req.pending);
  a_urgent_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!init_ref_hold && !self_refresh_q && debt_q >= debt_limit && debt_q > 0) |->
      ref_sched_req.urgent);

  // An owed refresh stays requested until it is paid
  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_sched_req.pending && debt_q > 0 && !ref_paid) |=>
      (ref_sched_req.pending || self_refresh_q));
  a_owed_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (debt_q > 0 && !self_refresh_q) |-> ref_sched_req.pending);

  // Debt moves by at most one per cycle, or drops its credit when refresh is off
  a_debt_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (interval_expired == ref_paid && !credit_drop) |=> $stable(
      debt_q
  ));
  a_credit_drop :
  assert property (@(posedge clk) disable iff (!rst_n) credit_drop |=> (debt_q == '0));

  a_status_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_regs_debt == ((debt_q > 0) ? debt_q[RefDebtW-1:0] : '0));

  a_sr_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_init_sr_ok |-> (debt_q < debt_limit) && (round_done_q == '0));

  // Same-bank rounds
  // The request names the lowest index not done, and the scheduler follows it
  a_round_open :
  assert property (@(posedge clk) disable iff (!rst_n) round_done_q != '1);
  a_round_next :
  assert property (@(posedge clk) disable iff (!rst_n) !round_done_q[round_next]);
  a_round_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (refsb_issued && !init_ref_hold) |-> (refsb_ba == round_next));
  a_request_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_sched_req.same_bank |-> (ref_sched_req.ba == round_next));

  // Placed commands
  logic [2:0] act_count;
  logic [2:0] maint_count;

  always_comb begin
    act_count   = '0;
    maint_count = '0;
    for (int i = 0; i < NumPicks; i++) begin
      if (pack_issue_s3[i].valid) begin
        if (pack_issue_s3[i].cmd == CMD_ACT) act_count++;
        if (pack_issue_s3[i].cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB}) maint_count++;
      end
    end
  end

  a_one_act :
  assert property (@(posedge clk) disable iff (!rst_n) act_count <= 3'd1);
  a_one_maint :
  assert property (@(posedge clk) disable iff (!rst_n) maint_count <= 3'd1);
  // No ACT goes into a refresh or RFM of its own bank in the same cycle
  logic           maint_all_now;
  logic [BaW-1:0] maint_ba_now;

  always_comb begin
    maint_all_now = 1'b0;
    maint_ba_now  = '0;
    for (int i = 0; i < NumPicks; i++) begin
      if (pack_issue_s3[i].valid) begin
        if (pack_issue_s3[i].cmd inside {CMD_REFAB, CMD_RFMAB}) maint_all_now = 1'b1;
        if (pack_issue_s3[i].cmd inside {CMD_REFSB, CMD_RFMSB}) maint_ba_now = pack_issue_s3[i].ba;
      end
    end
  end

  // Refreshes, RFMs and power commands come on the maintenance pick only, and
  // ACTs on the ACT or maintenance pick, placed or not, because the manager
  // decodes them there before the placed bits are known
  logic stray_cmd;

  always_comb begin
    stray_cmd = 1'b0;
    for (int i = 0; i < NumPicks; i++) begin
      if (i != int'(PICK_MAINT) && pack_issue_s3[i].cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB,
                                                          CMD_RFMSB, CMD_SRE, CMD_SRX})
        stray_cmd = 1'b1;
      if (i != int'(PICK_MAINT) && i != int'(PICK_ACT) && pack_issue_s3[i].cmd == CMD_ACT)
        stray_cmd = 1'b1;
    end
  end

  a_maint_pick_only :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_cmd);
  a_one_act_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pack_issue_s3[PICK_ACT].valid && pack_issue_s3[PICK_ACT].cmd == CMD_ACT &&
        pack_issue_s3[PICK_MAINT].cmd == CMD_ACT));

  a_act_apart_from_maint :
  assert property (@(posedge clk) disable iff (!rst_n)
      (act_issued && maint_count != '0) |->
      !(maint_all_now || (maint_ba_now == act_bank[BaW-1:0])));


  // Activate block
  // A bank is also blocked in the cycle its own ACT is being counted.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [RhCountW:0] count_next;

    assign count_next = {1'b0, count_q[b]} + (RhCountW + 1)'(act_hit[b]);

    a_block_at_thresh :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rh_block_thresh != '0 && count_next >= {1'b0, rh_block_thresh}) |->
        ref_sched_req.act_block[b]);
    a_block_only_near :
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_sched_req.act_block[b] |->
        (idx_owed[b%(1<<BaW)] ||
         (rh_block_thresh != '0 && (act_hit[b] || count_q[b] >= rh_block_thresh))));
  end

  // Firmware changes the thresholds only while traffic is disabled
  logic [RhCountW-1:0] block_thresh_q;
  logic [RhCountW-1:0] rfm_thresh_q;
  logic                thresh_stable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_thresh_q <= '0;
      rfm_thresh_q   <= '0;
    end else begin
      block_thresh_q <= rh_block_thresh;
      rfm_thresh_q   <= rh_rfm_thresh;
    end
  end

  assign thresh_stable = (block_thresh_q == rh_block_thresh) && (rfm_thresh_q == rh_rfm_thresh);

  // An ACT is placed two cycles after the scheduler read the block, and the
  // scheduler masks a bank for two cycles after it picked it.
  logic [NumBanks-1:0] act_block_q1;
  logic [NumBanks-1:0] act_block_q2;
  logic [         1:0] thresh_stable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_block_q1    <= '0;
      act_block_q2    <= '0;
      thresh_stable_q <= '0;
    end else begin
      act_block_q1    <= ref_sched_req.act_block;
      act_block_q2    <= act_block_q1;
      thresh_stable_q <= {thresh_stable_q[0], thresh_stable};
    end
  end

  a_act_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (act_issued && !init_ref_hold && thresh_stable && (&thresh_stable_q)) |->
      !act_block_q2[act_bank]);

  // Count updates
  // One count a cycle, the ACT first, and no ACT counted on a bank whose index
  // still owes a walk
  a_update_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(update_act && update_step));
  a_act_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_act && thresh_stable && (&thresh_stable_q)) |->
      !idx_owed[update_ba]);
  a_walk_progress :
  assert property (@(posedge clk) disable iff (!rst_n) (settling && !update_act) |-> update_step);

  // Restart across a controller reset
  // A seeded count is the top value, or the blocking threshold when the same
  // step clamps it. A clamp only lowers a count, and only to the threshold.
  a_seed_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_step && seed_step) |-> (unit_count == (clamp_step && rh_block_thresh != '0 ?
      rh_block_thresh : '1)));
  a_clamp_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_step && clamp_step && unit_raw >= rh_block_thresh) |->
      (unit_count == rh_block_thresh));
  a_clamp_below :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_step && (unit_count != unit_raw)) |->
      (clamp_step && unit_count < unit_raw && unit_count == rh_block_thresh));
  a_count_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_step || update_act) |=> (count_q[$past(
      update_bank
  )] == $past(
      unit_count
  )));

  // Seeding stops for good once dram_reset_n is low or the reset walk is over,
  // and clamping at the first counted ACT
  a_seed_needs_dram :
  assert property (@(posedge clk) disable iff (!rst_n) seed_step |-> (seed_q && dram_reset_n));
  a_seed_ends :
  assert property (@(posedge clk) disable iff (!rst_n) (!dram_reset_n || !settling) |=> !seed_q);
  a_seed_stays_off :
  assert property (@(posedge clk) disable iff (!rst_n) !seed_q |=> !seed_q);
  a_clamp_ends :
  assert property (@(posedge clk) disable iff (!rst_n) update_act |=> !clamp_q);
  a_clamp_stays_off :
  assert property (@(posedge clk) disable iff (!rst_n) !clamp_q |=> !clamp_q);

  // Refresh before RFM
  // A bank at the threshold makes an owed refresh urgent at once, while its RFM
  // waits for the first RD or WR of the row that its crossing ACT opened.
  logic [(1<<BaW)-1:0] idx_reach;
  logic [(1<<BaW)-1:0] idx_want;

  always_comb begin
    idx_reach = '0;
    idx_want  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (rfm_reach[b]) idx_reach[b%(1<<BaW)] = 1'b1;
      if (rfm_want[b]) idx_want[b%(1<<BaW)] = 1'b1;
    end
  end

  a_ref_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (debt_q > 0 && !maint_valid && !init_ref_hold && !self_refresh_q &&
       (ref_sched_req.same_bank ? idx_reach[ref_sched_req.ba] : (idx_reach != '0))) |->
      ref_sched_req.urgent);
  a_rfm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (debt_q > 0 && ref_sched_req.rfm_pending && ref_sched_req.rfm_same_bank &&
       ref_sched_req.same_bank) |-> (ref_sched_req.rfm_ba != ref_sched_req.ba));
  a_rfm_all_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (debt_q > 0 && !ref_sched_req.same_bank) |-> !ref_sched_req.rfm_pending);
  a_rfm_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_sched_req.rfm_pending |-> (idx_want != '0) && !settling && !self_refresh_q);
  a_rfm_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_sched_req.rfm_pending && ref_sched_req.rfm_same_bank) |->
      idx_want[ref_sched_req.rfm_ba]);

  // Kept RFMSB index
  // The name is carried across the cycles in which a walk or a hold keeps the
  // request low. It ends at a placed REF or RFM that covers it, at SRE, at a
  // threshold change, when RFMSB mode is cleared, or when an owed refresh holds
  // the index.
  logic           name_held;
  logic           name_now;
  logic [BaW-1:0] name_now_ba;
  logic           maint_cover_name;
  logic           sre_now;
  logic           name_end;
  logic           name_q;
  logic [BaW-1:0] name_ba_q;

  assign name_held = name_q && (debt_q > 0) && idx_reach[name_ba_q] &&
      (!ref_sched_req.same_bank || (round_next == name_ba_q));
  assign name_now = (ref_sched_req.rfm_pending && ref_sched_req.rfm_same_bank) ||
      (name_q && !name_held);
  assign name_now_ba = ref_sched_req.rfm_pending ? ref_sched_req.rfm_ba : name_ba_q;

  assign maint_cover_name = pack_issue_s3[PICK_MAINT].valid &&
      ((pack_issue_s3[PICK_MAINT].cmd inside {CMD_REFAB, CMD_RFMAB}) ||
       ((pack_issue_s3[PICK_MAINT].cmd inside {CMD_REFSB, CMD_RFMSB}) &&
        (pack_issue_s3[PICK_MAINT].ba == name_now_ba)));
  assign sre_now = pack_issue_s3[PICK_MAINT].valid && (pack_issue_s3[PICK_MAINT].cmd == CMD_SRE);
  assign name_end = maint_cover_name || sre_now || !thresh_stable || !rh_rfm_same_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      name_q    <= 1'b0;
      name_ba_q <= '0;
    end else begin
      name_q    <= name_now && !name_end;
      name_ba_q <= name_now_ba;
    end
  end

  a_rfm_index_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (name_q && ref_sched_req.rfm_pending && ref_sched_req.rfm_same_bank &&
       idx_want[name_ba_q] && !name_held) |->
      (ref_sched_req.rfm_ba == name_ba_q));

  // RFM service bound
  // A bank waits from the first cycle in which it wants an RFM with no
  // decrement outstanding, which is the cycle after its ACT is on the slots, or
  // after the first RD or WR of the row that its crossing ACT opened. A command
  // placed here is on the slots one cycle later, so a wait that has reached its
  // limit here can no longer be met.
  localparam int unsigned WaitW = 12;

  typedef logic [WaitW-1:0] wait_t;

  function automatic wait_t tck_cycles(wait_t tck);
    return (tck + wait_t'(7)) >> 3;
  endfunction

  logic                 maint_now;
  logic                 maint_now_all;
  logic                 maint_now_rfm;
  logic  [     BaW-1:0] maint_now_ba;
  wait_t                close_tck;
  wait_t                rfm_limit;
  wait_t                since_maint_q;
  logic                 last_all_q;
  logic  [     BaW-1:0] last_ba_q;
  logic  [         1:0] urgent_q;
  logic                 urgent_rise;
  logic  [(1<<BaW)-1:0] urgent_covers;
  logic  [(1<<BaW)-1:0] urgent_covers_q1;
  logic  [(1<<BaW)-1:0] urgent_covers_q2;
  logic                 hold_q;

  assign maint_now = pack_issue_s3[PICK_MAINT].valid &&
      pack_issue_s3[PICK_MAINT].cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB};
  assign maint_now_all = pack_issue_s3[PICK_MAINT].cmd inside {CMD_REFAB, CMD_RFMAB};
  assign maint_now_rfm = pack_issue_s3[PICK_MAINT].cmd inside {CMD_RFMAB, CMD_RFMSB};
  assign maint_now_ba = pack_issue_s3[PICK_MAINT].ba;

  always_comb begin
    close_tck = wait_t'(tim_ras);
    if (wait_t'(tim_rtp) > close_tck) close_tck = wait_t'(tim_rtp);
    if (wait_t'(tim_cwl) + wait_t'(8) + wait_t'(tim_wr) > close_tck)
      close_tck = wait_t'(tim_cwl) + wait_t'(8) + wait_t'(tim_wr);
    rfm_limit = tck_cycles(close_tck) + tck_cycles(wait_t'(tim_rp)) + wait_t'(8);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_maint_q    <= '1;
      last_all_q       <= 1'b0;
      last_ba_q        <= '0;
      urgent_q         <= '0;
      urgent_covers_q1 <= '0;
      urgent_covers_q2 <= '0;
      hold_q           <= 1'b0;
    end else begin
      if (maint_now) begin
        since_maint_q <= wait_t'(1);
        last_all_q    <= maint_now_all;
        last_ba_q     <= maint_now_ba;
      end else if (since_maint_q != '1) begin
        since_maint_q <= since_maint_q + wait_t'(1);
      end
      urgent_q <= {urgent_q[0], ref_sched_req.urgent};
      urgent_covers_q1 <= urgent_covers;
      urgent_covers_q2 <= urgent_covers_q1;
      hold_q <= init_ref_hold;
    end
  end

  assign urgent_rise = ref_sched_req.urgent && !urgent_q[0];

  // Indices whose RFM the urgent refresh holds back
  always_comb begin
    urgent_covers = '0;
    if (ref_sched_req.urgent) begin
      if (ref_sched_req.same_bank) urgent_covers[ref_sched_req.ba] = 1'b1;
      else urgent_covers = '1;
    end
  end

  // Indices with a bank waiting, now and in the cycle before
  logic [(1<<BaW)-1:0] idx_waiting;
  logic [(1<<BaW)-1:0] idx_waiting_q;

  always_comb begin
    idx_waiting = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (rfm_want[b] && !settling && !self_refresh_q) idx_waiting[b%(1<<BaW)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idx_waiting_q <= '0;
    else idx_waiting_q <= idx_waiting;
  end

  // A refresh that turns urgent in the wait restarts it, and the banks of every
  // urgent refresh in the wait share the PREs with the RFM. While the command
  // list or the power sequencer holds the scheduler the wait is not counted,
  // and it starts again in the first cycle after the hold.
  for (genvar b = 0; b < NumBanks; b++) begin : g_rfm_wait
    localparam logic [BaW-1:0] Index = BaW'(b % (1 << BaW));

    logic waiting;
    logic covers_last;
    logic covers_now;
    wait_t gap_limit;
    wait_t close_banks;
    wait_t wait_q;
    logic [(1<<BaW)-1:0] ahead_q;
    logic [(1<<BaW)-1:0] named_q;
    logic urgent_seen_q;
    logic urgent_all_q;

    assign waiting = rfm_want[b] && !settling && !self_refresh_q;
    assign close_banks = (!rh_rfm_same_bank || urgent_all_q) ? wait_t'(32) :
                         urgent_seen_q ? wait_t'(16) : wait_t'(8);
    assign covers_last = !rh_rfm_same_bank || last_all_q || (last_ba_q == Index) ||
        named_q[last_ba_q];
    assign covers_now = maint_now_all || (maint_now_ba == Index);
    assign gap_limit = tck_cycles(
        last_all_q ? wait_t'(tim_rfc_ab) : covers_last ? wait_t'(tim_rfc_sb) : wait_t'(tim_refsbrd)
    ) + wait_t'(4);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q <= '0;
      else if (!waiting || urgent_rise || init_ref_hold) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + wait_t'(1);
    end

    // Indices the RFMSB request named during the wait. The RFMSB of a named
    // index may come first, and it waits tRFC_sb after a command of its index.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) named_q <= '0;
      else if (!waiting || init_ref_hold) named_q <= '0;
      else if (name_q) named_q[name_ba_q] <= 1'b1;
    end

    // Indices whose request is older than this bank's wait, or as old and
    // lower, may have their RFMSB placed first. Every waiting bank starts again
    // after a hold, so only the kept name is older then.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ahead_q <= '0;
      else if (!waiting) ahead_q <= '0;
      else if (wait_q == '0) begin
        ahead_q <= hold_q ? '0 : idx_waiting_q;
        for (int i = 0; i < int'(Index); i++) begin
          ahead_q[i] <= (!hold_q && idx_waiting_q[i]) || idx_waiting[i];
        end
        if (name_q) ahead_q[name_ba_q] <= 1'b1;
      end else ahead_q <= ahead_q & idx_waiting;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        urgent_seen_q <= 1'b0;
        urgent_all_q  <= 1'b0;
      end else if (!waiting) begin
        urgent_seen_q <= 1'b0;
        urgent_all_q  <= 1'b0;
      end else if (ref_sched_req.urgent) begin
        urgent_seen_q <= 1'b1;
        if (!ref_sched_req.same_bank) urgent_all_q <= 1'b1;
      end
    end

    a_rfm_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        (waiting && !init_ref_hold && wait_q >= rfm_limit + close_banks) |->
        (since_maint_q <= gap_limit));

    // Only an RFMSB to an index requested ahead of this bank, an RFMSB to any
    // index while an urgent refresh holds the bank's own back, an urgent
    // refresh, or a REF or RFM picked before the wait began goes ahead of the
    // bank's own command. Urgency is taken from the pick cycle, two cycles
    // before the placement.
    a_rfm_wait_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        (waiting && !init_ref_hold && maint_now && !covers_now) |->
        ((!maint_now_rfm && urgent_q[1]) || (wait_q <= wait_t'(1)) ||
         (maint_now_rfm && (urgent_covers_q2[Index] || ahead_q[maint_now_ba]))));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind cmb_refresh_rh cmb_refresh_rh_chk u_refresh_rh_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ref_postpone    (cfg.ref_postpone),
    .ref_pullin      (cfg.ref_pullin),
    .rh_block_thresh (cfg.rh_block_thresh),
    .rh_rfm_thresh   (cfg.rh_rfm_thresh),
    .init_ref_hold   (init_ref_hold),
    .pack_issue_s3   (pack_issue_s3),
    .ref_sched_req   (ref_sched_req),
    .ref_regs_debt   (ref_regs_debt),
    .ref_init_sr_ok  (ref_init_sr_ok),
    .debt_q          (debt_q),
    .ref_paid        (ref_paid),
    .interval_expired(interval_expired),
    .credit_drop     (credit_drop),
    .self_refresh_q  (self_refresh_q),
    .refsb_issued    (refsb_issued),
    .refsb_ba        (refsb_ba),
    .act_issued      (act_issued),
    .act_bank        (act_bank),
    .round_done_q    (round_done_q),
    .round_next      (round_next),
    .count_q         (count_q),
    .act_hit         (act_hit),
    .rfm_reach       (rfm_reach),
    .rfm_want        (rfm_want),
    .maint_valid     (maint_valid),
    .settling        (settling),
    .idx_owed        (idx_owed),
    .update_act      (issue_q.act),
    .update_step     (step),
    .update_ba       (unit_bank[BaW-1:0]),
    .update_bank     (unit_bank),
    .dram_reset_n    (init_ref_dram_reset_n),
    .seed_q          (seed_q),
    .clamp_q         (clamp_q),
    .seed_step       (seed_step),
    .clamp_step      (clamp_step),
    .unit_raw        (unit_raw),
    .unit_count      (unit_count),
    .rh_rfm_same_bank(cfg.rh_rfm_same_bank),
    .tim_ras         (cfg.tim.ras),
    .tim_rtp         (cfg.tim.rtp),
    .tim_wr          (cfg.tim.wr),
    .tim_cwl         (cfg.tim.cwl),
    .tim_rp          (cfg.tim.rp),
    .tim_rfc_ab      (cfg.tim.rfc_ab),
    .tim_rfc_sb      (cfg.tim.rfc_sb),
    .tim_refsbrd     (cfg.tim.refsbrd)
);
