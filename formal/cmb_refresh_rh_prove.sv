// Formal harness of the refresh and row-hammer manager with a free command path
module cmb_refresh_rh_prove
  import cmb_pkg::*;
#(
    // Cycles an urgent request may wait before the command path serves it
    parameter int unsigned Bound     = 1,
    // Largest threshold and decrement, by default any the register holds
    parameter int unsigned MaxThresh = (1 << RhCountW) - 1,
    // The debt proof turns row hammer off, and the count proof checks counts only
    parameter bit          RowHammer = 1'b1,
    // The DRAM kept its counts through the reset, which the reference starts from
    parameter bit          Kept      = 1'b0
) (
    input logic clk,

    input cmb_cfg_t                cfg_in,
    input logic                    act_valid,
    input logic     [   BankW-1:0] act_bank_in,
    input logic     [         2:0] maint_sel,
    input logic     [     BaW-1:0] maint_ba_in,
    input logic                    maint_placed,
    input logic                    freeze,
    input logic     [RhCountW-1:0] start_count_a,
    input logic     [RhCountW-1:0] start_count_b
);

  localparam int unsigned NumIdx = 1 << BaW;
  localparam int unsigned MinInterval = 4 * (Bound + 1) + 1;

  // Two banks of different index and group carry a reference count
  localparam int unsigned RefBankA = 0;
  localparam int unsigned RefBankB = 13;

  typedef logic signed [RefDebtW:0] debt_t;
  typedef logic [RhCountW-1:0] count_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Configuration chosen at reset and held
  cmb_cfg_t cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) cfg <= cfg_in;
  end

  always_comb begin
    assume (cfg.ref_interval >= RefIntervalW'(MinInterval));
    assume (cfg.ref_interval <= RefIntervalW'(MinInterval + 3));
    assume (cfg.ref_postpone >= RefDebtW'(1) && cfg.ref_postpone <= RefDebtW'(3));
    assume (cfg.ref_pullin <= RefDebtW'(2));
    if (RowHammer) begin
      assume (cfg.rh_block_thresh <= count_t'(MaxThresh));
      assume (cfg.rh_rfm_thresh <= count_t'(MaxThresh));
    end else begin
      assume (cfg.rh_block_thresh == '0);
      assume (cfg.rh_rfm_thresh == '0);
    end
    assume (cfg.rh_ref_dec <= count_t'(MaxThresh));
    assume (cfg.rh_rfm_dec <= count_t'(MaxThresh));

    // Before the reset the device counts stayed at the blocking threshold or
    // below, and firmware sets it no lower afterwards
    if (!rst_n && cfg_in.rh_block_thresh != '0) begin
      assume (start_count_a <= cfg_in.rh_block_thresh);
      assume (start_count_b <= cfg_in.rh_block_thresh);
    end
  end

  // Command path
  // At most one ACT and one maintenance command a cycle, placed in picks 1 and 3.
  // A maintenance pick may also be left unplaced, and only placed commands count.
  cmb_ref_req_t                req;
  cmb_issue_t   [NumPicks-1:0] issue;
  cmb_cmd_e                    pick_cmd;
  cmb_cmd_e                    maint_cmd;
  logic         [RefDebtW-1:0] regs_debt;
  logic                        init_due;
  logic                        sr_ok;

  always_comb begin
    unique case (maint_sel)
      3'd1:    pick_cmd = CMD_REFAB;
      3'd2:    pick_cmd = CMD_REFSB;
      3'd3:    pick_cmd = CMD_RFMAB;
      3'd4:    pick_cmd = CMD_RFMSB;
      3'd5:    pick_cmd = CMD_SRE;
      3'd6:    pick_cmd = CMD_SRX;
      default: pick_cmd = CMD_NOP;
    endcase
    maint_cmd = maint_placed ? pick_cmd : CMD_NOP;

    issue = '0;
    issue[PICK_ACT].valid = act_valid;
    issue[PICK_ACT].cmd = CMD_ACT;
    issue[PICK_ACT].bg = act_bank_in[BankW-1:BaW];
    issue[PICK_ACT].ba = act_bank_in[BaW-1:0];
    issue[PICK_MAINT].valid = (maint_cmd != CMD_NOP);
    issue[PICK_MAINT].cmd = pick_cmd;
    issue[PICK_MAINT].ba = maint_ba_in;
  end

  cmb_refresh_rh u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .init_ref_hold        (1'b0),
      .init_ref_freeze      (freeze),
      .init_ref_dram_reset_n(Kept),
      .pack_issue_s3        (issue),
      .ref_sched_req        (req),
      .ref_regs_debt        (regs_debt),
      .ref_init_due         (init_due),
      .ref_init_sr_ok       (sr_ok)
  );

  // Reference bookkeeping
  logic                     in_sr_q;
  logic  [RefIntervalW-1:0] left_q;
  logic                     expiry;
  debt_t                    debt_q;
  logic  [      NumIdx-1:0] done_q;
  logic                     is_refab;
  logic                     is_refsb;
  logic                     is_rfm;
  logic                     round_end;
  logic                     paid;
  logic  [         Bound:0] urgent_wait_q;

  assign is_refab  = (maint_cmd == CMD_REFAB);
  assign is_refsb  = (maint_cmd == CMD_REFSB);
  assign is_rfm    = (maint_cmd == CMD_RFMAB) || (maint_cmd == CMD_RFMSB);
  assign round_end = is_refsb && ((done_q | (NumIdx'(1) << maint_ba_in)) == '1);
  assign paid      = is_refab || round_end;
  assign counting  = !in_sr_q && (maint_cmd != CMD_SRE) && !freeze;
  assign expiry    = cfg.ref_enable && counting && (left_q == RefIntervalW'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_sr_q       <= 1'b0;
      left_q        <= '0;
      debt_q        <= '0;
      done_q        <= '0;
      urgent_wait_q <= '0;
    end else begin
      if (maint_cmd == CMD_SRE) in_sr_q <= 1'b1;
      if (maint_cmd == CMD_SRX) in_sr_q <= 1'b0;

      if (!cfg.ref_enable) left_q <= '0;
      else if (counting) begin
        if (left_q <= RefIntervalW'(1)) left_q <= cfg.ref_interval;
        else left_q <= left_q - 1'b1;
      end

      if (!cfg.ref_enable && debt_q < 0) debt_q <= '0;
      else if (expiry && !paid) debt_q <= debt_q + 1'b1;
      else if (paid && !expiry && debt_q > (cfg.ref_enable ? -debt_t'({1'b0, cfg.ref_pullin}) : debt_t'(0)))
        debt_q <= debt_q - 1'b1;

      if (paid) done_q <= '0;
      else if (is_refsb) done_q[maint_ba_in] <= 1'b1;

      if (req.urgent && !(is_refab || is_refsb)) urgent_wait_q <= urgent_wait_q + 1'b1;
      else urgent_wait_q <= '0;
    end
  end

  // Reference activation counts of two banks, updated at placement. The unit
  // counts from its registered copy of the placed commands, so its next count
  // is the reference.
  count_t ref_count_a_q;
  count_t ref_count_b_q;

  function automatic count_t next_count(count_t count, int unsigned bank);
    logic   covered;
    count_t dec;
    covered = (is_refab || is_refsb || is_rfm) &&
        ((maint_cmd == CMD_REFAB) || (maint_cmd == CMD_RFMAB) ||
         (maint_ba_in == BaW'(bank % NumIdx)));
    dec = is_rfm ? cfg.rh_rfm_dec : cfg.rh_ref_dec;
    if (act_valid && act_bank_in == BankW'(bank) && count != '1) return count + 1'b1;
    if (covered) return (count > dec) ? count - dec : '0;
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count_a_q <= Kept ? start_count_a : '0;
      ref_count_b_q <= Kept ? start_count_b : '0;
    end else begin
      ref_count_a_q <= next_count(ref_count_a_q, RefBankA);
      ref_count_b_q <= next_count(ref_count_b_q, RefBankB);
    end
  end

  // A REF or RFM of a kind whose walk on one of its indices is still owed
  function automatic logic repeats_owed_walk();
    logic repeats;
    int   kind;
    repeats = 1'b0;
    kind = is_rfm ? 1 : 0;
    if (is_refab || is_refsb || is_rfm) begin
      for (int i = 0; i < NumIdx; i++) begin
        if ((is_refab || maint_cmd == CMD_RFMAB || maint_ba_in == BaW'(i)) &&
            (u_dut.owe_now[kind][i] ||
             (u_dut.walk_q && u_dut.walk_ba_q == BaW'(i) && int'(u_dut.walk_kind_q) == kind)))
          repeats = 1'b1;
      end
    end
    return repeats;
  endfunction

  // Contract of the command path
  always_comb begin
    if (rst_n) begin
      // ACTs only to unblocked banks, never in self-refresh, never into a refresh
      if (act_valid) begin
        assume (!req.act_block[act_bank_in]);
        assume (!in_sr_q);
        assume (!((is_refab || maint_cmd == CMD_RFMAB) ||
                  ((is_refsb || maint_cmd == CMD_RFMSB) &&
                   maint_ba_in == act_bank_in[BaW-1:0])));
      end

      // Refreshes and RFMs as requested
      if (is_refab) assume (req.pending && !req.same_bank && !in_sr_q);
      if (is_refsb) assume (req.pending && req.same_bank && maint_ba_in == req.ba && !in_sr_q);
      if (maint_cmd == CMD_RFMAB) assume (req.rfm_pending && !req.rfm_same_bank);
      if (maint_cmd == CMD_RFMSB)
        assume (req.rfm_pending && req.rfm_same_bank && maint_ba_in == req.rfm_ba);

      // Self-refresh entry waits for the manager, and nothing but SRX goes in it
      if (maint_cmd == CMD_SRE) assume (sr_ok && !in_sr_q);
      if (in_sr_q) assume (maint_cmd == CMD_NOP || maint_cmd == CMD_SRX);
      if (maint_cmd == CMD_SRX) assume (in_sr_q);

      // An urgent refresh is served within Bound cycles
      if (urgent_wait_q >= (Bound + 1)'(Bound))
        assume (req.same_bank ? (is_refsb || is_refab) : is_refab);

      // tRFC as the timing engine keeps it: a REF or RFM never covers a bank
      // index whose walk of the same kind is still owed
      if (RowHammer && repeats_owed_walk()) assume (1'b0);
    end
  end

  // REFsb still owed in the round that pays the debt down
  int unsigned refs_left;

  always_comb begin
    refs_left = 1;
    if (cfg.ref_same_bank) refs_left = NumIdx - $countones(done_q);
  end

  logic counts_within;

  always_comb begin
    counts_within = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if ({1'b0, u_dut.count_q[b]} + (RhCountW + 1)'(u_dut.act_hit[b]) >
          {1'b0, cfg.rh_block_thresh})
        counts_within = 1'b0;
    end
  end

  // Count with the decrements still owed to it and the ACT being counted
  // applied, in placement order because no ACT is counted on an owed bank
  function automatic count_t owed_from(count_t start, int unsigned bank);
    count_t count;
    int     index;
    int     group;
    index = bank % NumIdx;
    group = bank / NumIdx;
    count = start;
    if (u_dut.owe_now[0][index] ||
        (u_dut.walk_q && u_dut.walk_ba_q == BaW'(index) && u_dut.walk_kind_q == 0 &&
         BgW'(group) >= u_dut.walk_bg_q))
      count = (count > cfg.rh_ref_dec) ? count - cfg.rh_ref_dec : '0;
    if (u_dut.owe_now[1][index] ||
        (u_dut.walk_q && u_dut.walk_ba_q == BaW'(index) && u_dut.walk_kind_q == 1 &&
         BgW'(group) >= u_dut.walk_bg_q))
      count = (count > cfg.rh_rfm_dec) ? count - cfg.rh_rfm_dec : '0;
    if (u_dut.act_hit[bank] && count != '1) count = count + 1'b1;
    return count;
  endfunction

  function automatic count_t owed_count(int unsigned bank);
    return owed_from(u_dut.count_q[bank], bank);
  endfunction

  // Value a seed writes, before any clamp is turned off by an ACT
  count_t seed_value;

  assign seed_value = (u_dut.clamp_q && cfg.rh_block_thresh != '0) ? cfg.rh_block_thresh : '1;

  // A bank whose count the reset walk has still to seed
  function automatic logic seed_owed(int unsigned bank);
    int index;
    int group;
    index = bank % NumIdx;
    group = bank / NumIdx;
    return u_dut.seed_q && (u_dut.owe_now[2][index] ||
        (u_dut.walk_q && u_dut.walk_ba_q == BaW'(index) && u_dut.walk_kind_q == 2 &&
         BgW'(group) >= u_dut.walk_bg_q));
  endfunction

  // Flags of every bank that owes no compare
  logic flags_match;

  always_comb begin
    flags_match = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if (!(u_dut.owe_now[2][b%NumIdx] ||
            (u_dut.walk_q && u_dut.walk_ba_q == BaW'(b % NumIdx) && u_dut.walk_kind_q == 2 &&
             BgW'(b / NumIdx) >= u_dut.walk_bg_q)) &&
          (u_dut.block_q[b] != (u_dut.count_q[b] >= u_dut.thresh_q.block) ||
           u_dut.rfm_q[b] != (u_dut.count_q[b] >= u_dut.thresh_q.rfm)))
        flags_match = 1'b0;
    end
  end

  // Cycles since reset, up to 3
  logic [1:0] run_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) run_age_q <= '0;
    else if (run_age_q != '1) run_age_q <= run_age_q + 1'b1;
  end

  // Kept RFMSB name, carried across the cycles in which the request is low. A
  // REF or RFM that covers it or an SRE ends it, and so does an owed refresh
  // that holds its index.
  logic           name_q;
  logic [BaW-1:0] name_ba_q;
  logic           name_held;
  logic           name_now;
  logic [BaW-1:0] name_now_ba;
  logic           name_cover;
  logic           name_cover_q;

  assign name_held = name_q && u_dut.idx_held[name_ba_q];
  assign name_now = (req.rfm_pending && req.rfm_same_bank) || (name_q && !name_held);
  assign name_now_ba = req.rfm_pending ? req.rfm_ba : name_ba_q;
  assign name_cover = is_refab || (maint_cmd == CMD_RFMAB) ||
      ((is_refsb || maint_cmd == CMD_RFMSB) && maint_ba_in == name_now_ba);

  always_ff @(posedge clk) begin
    name_q       <= rst_n && name_now && !name_cover && (maint_cmd != CMD_SRE);
    name_ba_q    <= name_now_ba;
    name_cover_q <= rst_n && name_now && name_cover;
  end

  // Properties
  always_comb begin
    if (rst_n && !RowHammer) begin
      // The debt never passes its limit, and the unit reports the reference debt
      a_debt_limit : assert (debt_q <= debt_t'({1'b0, cfg.ref_postpone}));
      a_status_debt : assert (regs_debt == ((debt_q > 0) ? debt_q[RefDebtW-1:0] : '0));
      a_init_due : assert (init_due == ((debt_q > 0) && !in_sr_q));

      // A round goes in index order and never repeats an index
      if (req.same_bank && req.pending) a_round_order : assert (!done_q[req.ba]);
      if (done_q != '0) a_round_pending : assert (req.pending || in_sr_q);

      // Induction helpers: the unit's state is the reference state, and at the
      // limit the rest of the round fits in what is left of the interval
      a_ref_debt : assert (u_dut.debt_q == debt_q);
      a_ref_round : assert (u_dut.round_done_q == done_q);
      a_ref_interval : assert (u_dut.interval_left_q == left_q);
      a_ref_self_refresh : assert (u_dut.self_refresh_q == in_sr_q);
      a_wait_bound : assert (urgent_wait_q <= (Bound + 1)'(Bound));
      a_interval_bound : assert (left_q <= cfg.ref_interval);
      if (!cfg.ref_same_bank) a_no_round : assert (done_q == '0);
      if (in_sr_q) a_sr_entry : assert (debt_q < debt_t'({1'b0, cfg.ref_postpone}) && done_q == '0);
      if (debt_q == debt_t'({1'b0, cfg.ref_postpone})) begin
        a_limit_counting : assert (cfg.ref_enable && left_q != '0);
        a_limit_slack :
        assert ({1'b0, left_q} + (RefIntervalW + 1)'(urgent_wait_q) >=
                (RefIntervalW + 1)'(refs_left * (Bound + 1)));
      end
    end

    if (rst_n && RowHammer) begin
      // An RFMSB request names the kept index while that index still wants an
      // RFM and no owed refresh holds it
      if (name_q && req.rfm_pending && req.rfm_same_bank && u_dut.idx_want[name_ba_q] && !name_held)
        a_rfm_index_kept : assert (req.rfm_ba == name_ba_q);

      // Induction helpers: the manager's name is the kept one, and ends a
      // cycle after the placement that covers it or the SRE
      a_name_self_refresh : assert (u_dut.self_refresh_q == in_sr_q);
      if (in_sr_q) a_name_none : assert (!name_q);
      if (!name_cover_q && !in_sr_q) a_name_kept : assert (u_dut.rfm_named_q == name_q);
      if (name_q) a_name_index : assert (u_dut.rfm_named_ba_q == name_ba_q);

      // No count passes the blocking threshold. After a reset that the DRAM
      // kept through, the unit's counts may sit above it, blocked.
      if (cfg.rh_block_thresh != '0) begin
        if (!Kept) a_count_block : assert (counts_within);
        a_ref_count_block_a : assert (ref_count_a_q <= cfg.rh_block_thresh);
        a_ref_count_block_b : assert (ref_count_b_q <= cfg.rh_block_thresh);
      end

      // The unit's counts, with the decrements still owed, follow the
      // reference a cycle later, or stay at or above it once seeded
      if (!Kept) begin
        a_count_a : assert (owed_count(RefBankA) == ref_count_a_q);
        a_count_b : assert (owed_count(RefBankB) == ref_count_b_q);
      end else begin
        a_cover_a : assert (seed_owed(RefBankA) || owed_count(RefBankA) >= ref_count_a_q);
        a_cover_b : assert (seed_owed(RefBankB) || owed_count(RefBankB) >= ref_count_b_q);

        // Induction helpers: a count still to be seeded will cover the
        // reference once the seed and the decrements owed after it are in
        if (seed_owed(RefBankA))
          a_seed_cover_a : assert (owed_from(seed_value, RefBankA) >= ref_count_a_q);
        if (seed_owed(RefBankB))
          a_seed_cover_b : assert (owed_from(seed_value, RefBankB) >= ref_count_b_q);
        if (!u_dut.seed_q) a_seed_done : assert (!seed_owed(RefBankA) && !seed_owed(RefBankB));
      end

      // Induction helpers: the flags describe the stored counts except where
      // a compare is owed, the thresholds are the configured ones once reset
      // is over, and every ACT is counted on a bank whose index owes nothing
      a_flags : assert (flags_match);
      if (run_age_q >= 2'd2)
        a_thresh : assert (u_dut.thresh_q == {cfg.rh_block_thresh, cfg.rh_rfm_thresh});
      if (run_age_q >= 2'd2) a_no_eval : assert (u_dut.owe_q[2] == '0 || !u_dut.thresh_changed);
      if (u_dut.walk_q) a_one_walk : assert (!u_dut.owe_q[u_dut.walk_kind_q][u_dut.walk_ba_q]);
      if (u_dut.walk_q) a_walk_kind : assert (u_dut.walk_kind_q != 2'd3);
      if (u_dut.issue_q.act)
        a_act_clear : assert (!u_dut.idx_owed[u_dut.issue_q.act_bank[BaW-1:0]]);
    end
  end

endmodule
