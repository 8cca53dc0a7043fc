// Last stage of the scheduler. The four picks are placed in the order CAS, ACT,
// PRE, maintenance, each at the first run of free slots at or after the earliest
// slot the timing engine allows. A pick that does not fit, or that clashes with a
// pick already placed this cycle, is withheld and stays queued. The placed picks
// are reported back the same cycle, and each is registered in its first slot
// toward the PHY.
module cmb_slot_packer
  import cmb_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // Only the slot occupancies are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  cmb_slot_t [NumPicks-1:0]                    sched_pack_pick_s3,
    input  logic      [NumPicks-1:0][SlotsPerCycle-1:0] timing_pack_legal_s3,

    output cmb_issue_t    [NumPicks-1:0] pack_issue_s3,
    output cmb_slot_vec_t                phy_slot_q
);

  typedef logic [SlotsPerCycle-1:0] slot_mask_t;

  // Command kinds, at most one of each per cycle
  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_ACT,
    KIND_CAS,
    KIND_PRE,
    KIND_REF,
    KIND_POWER,
    KIND_MODE
  } kind_e;

  // Banks a command covers
  typedef enum logic [1:0] {
    COVER_NONE,
    COVER_BANK,
    COVER_BA,
    COVER_ALL
  } cover_e;

  function automatic kind_e kind_of(cmb_cmd_e cmd);
    unique case (cmd)
      CMD_ACT: return KIND_ACT;
      CMD_RD, CMD_WR: return KIND_CAS;
      CMD_PRE, CMD_PREA, CMD_PRESB: return KIND_PRE;
      CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB: return KIND_REF;
      CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX: return KIND_POWER;
      CMD_MRW, CMD_MPC: return KIND_MODE;
      default: return KIND_NONE;
    endcase
  endfunction

  function automatic cover_e cover_of(cmb_cmd_e cmd);
    unique case (cmd)
      CMD_ACT, CMD_RD, CMD_WR, CMD_PRE: return COVER_BANK;
      CMD_PRESB, CMD_REFSB, CMD_RFMSB: return COVER_BA;
      CMD_PREA, CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX: return COVER_ALL;
      default: return COVER_NONE;
    endcase
  endfunction

  // Occupancies pass through a register to keep the configuration out of the
  // placement path. Nothing is placed until it has been loaded once after reset.
  logic [NumCmdCodes-1:0][OccW-1:0] occ_q;
  logic                             occ_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) occ_loaded_q <= 1'b0;
    else occ_loaded_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    occ_q <= cfg.occ;
  end

  // Static per-pick attributes, from the registered picks only
  // The timing engine gives no slot to a command outside its pick's kind, so the
  // occupancy of the first three picks is read for their own commands only.
  kind_e      [NumPicks-1:0]               pick_kind;
  cover_e     [NumPicks-1:0]               pick_cover;
  logic       [NumPicks-1:0][    OccW-1:0] pick_occ;
  slot_mask_t [NumPicks-1:0]               pick_fill;
  logic       [NumPicks-1:0][NumPicks-1:0] pick_clash;

  always_comb begin
    cmb_cmd_e maint_cmd;
    maint_cmd = sched_pack_pick_s3[PICK_MAINT].cmd;
    pick_occ[PICK_CAS] = (sched_pack_pick_s3[PICK_CAS].cmd == CMD_WR) ? occ_q[CMD_WR] :
        occ_q[CMD_RD];
    pick_occ[PICK_ACT] = occ_q[CMD_ACT];
    unique case (sched_pack_pick_s3[PICK_PRE].cmd)
      CMD_PREA:  pick_occ[PICK_PRE] = occ_q[CMD_PREA];
      CMD_PRESB: pick_occ[PICK_PRE] = occ_q[CMD_PRESB];
      default:   pick_occ[PICK_PRE] = occ_q[CMD_PRE];
    endcase
    if (int'(maint_cmd) < NumCmdCodes) pick_occ[PICK_MAINT] = occ_q[maint_cmd];
    else pick_occ[PICK_MAINT] = '0;

    for (int i = 0; i < NumPicks; i++) begin
      pick_kind[i]  = kind_of(sched_pack_pick_s3[i].cmd);
      pick_cover[i] = cover_of(sched_pack_pick_s3[i].cmd);
      if (pick_occ[i] == '0) pick_occ[i] = OccW'(1);
      pick_fill[i] = '0;
      for (int k = 0; k < SlotsPerCycle; k++) pick_fill[i][k] = (OccW'(k) < pick_occ[i]);
    end

    // Two picks clash when they share a kind, cover a common bank, or either is
    // a power command, which goes out only in an otherwise empty cycle.
    for (int i = 0; i < NumPicks; i++) begin
      for (int j = 0; j < NumPicks; j++) begin
        logic same_bank;
        logic same_ba;
        logic overlap;
        same_ba   = (sched_pack_pick_s3[i].ba == sched_pack_pick_s3[j].ba);
        same_bank = same_ba && (sched_pack_pick_s3[i].bg == sched_pack_pick_s3[j].bg);
        if ((pick_cover[i] == COVER_NONE) || (pick_cover[j] == COVER_NONE)) overlap = 1'b0;
        else if ((pick_cover[i] == COVER_ALL) || (pick_cover[j] == COVER_ALL)) overlap = 1'b1;
        else if ((pick_cover[i] == COVER_BA) || (pick_cover[j] == COVER_BA)) overlap = same_ba;
        else overlap = same_bank;
        pick_clash[i][j] = overlap || (pick_kind[i] == pick_kind[j]) ||
            (pick_kind[i] == KIND_POWER) || (pick_kind[j] == KIND_POWER);
      end
    end
  end

  // Sequential placement
  // Each pick sees the slots taken and the picks placed before it, handed down
  // the chain of placement blocks. A pick is placed by its command alone, and its
  // valid bit, which the scheduler may clear late in the cycle, only gates the
  // report. A cancelled pick therefore keeps its slots for the cycle. The
  // scheduler only fills in the command of a valid pick, so this costs slots only
  // in the cycle a registered pick is cancelled.
  logic [NumPicks-1:0]               placed;
  logic [NumPicks-1:0][SlotIdxW-1:0] placed_slot;

  // A same-bank refresh or RFM must not start before the ACT of its cycle, because
  // tREFSBRD holds every ACT after it. The slots up to the end of the placed ACT
  // are therefore kept out of its reach.
  logic       maint_after_act;
  slot_mask_t act_reach;

  assign maint_after_act = (sched_pack_pick_s3[PICK_MAINT].cmd == CMD_REFSB) ||
      (sched_pack_pick_s3[PICK_MAINT].cmd == CMD_RFMSB);

  always_comb begin
    for (int k = 0; k < SlotsPerCycle; k++) begin
      act_reach[k] = (g_place[PICK_ACT].taken >> k) != '0;
    end
  end

  // Fit of the maintenance pick
  // The maintenance pick's valid bit ends the longest chain of the placement loop.
  // We work out its fit for every start slot of the PRE pick and for no PRE, so the
  // PRE pick only selects the answer. Entry SlotsPerCycle stands for no PRE placed.
  slot_mask_t                   maint_fill;
  slot_mask_t                   maint_allowed;
  slot_mask_t                   maint_used_base;
  logic                         maint_blocked_base;
  logic                         maint_clash_pre;
  logic       [SlotsPerCycle:0] maint_fit_at;
  logic                         maint_fit_fast;

  assign maint_fill = pick_fill[PICK_MAINT];
  assign maint_allowed = g_place[PICK_MAINT].start_allowed;
  assign maint_used_base = g_place[PICK_PRE].used_before |
      (maint_after_act && g_place[PICK_ACT].fit ? act_reach : '0);
  assign maint_blocked_base = (pick_kind[PICK_MAINT] == KIND_NONE) || !occ_loaded_q ||
      ((g_place[PICK_PRE].placed_before & pick_clash[PICK_MAINT]) != '0);
  assign maint_clash_pre = pick_clash[PICK_MAINT][PICK_PRE];

  always_comb begin
    for (int s = 0; s <= SlotsPerCycle; s++) begin
      slot_mask_t used;
      used = maint_used_base;
      if (s < SlotsPerCycle) used |= pick_fill[PICK_PRE] << s;
      maint_fit_at[s] = 1'b0;
      for (int k = 0; k < SlotsPerCycle; k++) begin
        maint_fit_at[s] |= maint_allowed[k] && ((used & (maint_fill << k)) == '0);
      end
    end
  end

  assign maint_fit_fast = !maint_blocked_base &&
      (g_place[PICK_PRE].fit ? !maint_clash_pre &&
          ((g_place[PICK_PRE].first & maint_fit_at[SlotsPerCycle-1:0]) != '0) :
          maint_fit_at[SlotsPerCycle]);

  // First free run at or after an allowed start, kept one-hot so the slots it
  // takes need no decode
  typedef struct packed {
    slot_mask_t          first;
    slot_mask_t          taken;
    logic [SlotIdxW-1:0] slot;
  } run_t;

  function automatic run_t first_run(slot_mask_t allowed, slot_mask_t fill, slot_mask_t used);
    slot_mask_t start_ok;
    run_t       run;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      start_ok[k] = allowed[k] && ((used & (fill << k)) == '0);
    end
    run = '0;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      run.first[k] = start_ok[k] && ((start_ok & ((slot_mask_t'(1) << k) - 1'b1)) == '0);
      run.taken |= (fill << k) & {SlotsPerCycle{run.first[k]}};
      run.slot |= SlotIdxW'(k) & {SlotIdxW{run.first[k]}};
    end
    return run;
  endfunction

  for (genvar i = 0; i < NumPicks; i++) begin : g_place
    slot_mask_t                used_before;
    logic       [NumPicks-1:0] placed_before;
    logic                      blocked;
    slot_mask_t                start_allowed;
    run_t                      run;
    slot_mask_t                first;
    logic                      fit;
    logic       [SlotIdxW-1:0] slot;

    if (i == 0) begin : g_first
      assign used_before   = '0;
      assign placed_before = '0;
    end else if (i == PICK_MAINT) begin : g_last
      assign used_before = g_place[i-1].g_next.used_after |
          (maint_after_act && g_place[PICK_ACT].fit ? act_reach : '0);
      assign placed_before = g_place[i-1].g_next.placed_after;
    end else begin : g_chain
      assign used_before   = g_place[i-1].g_next.used_after;
      assign placed_before = g_place[i-1].g_next.placed_after;
    end

    // Start slots allowed by timing and by the end of the cycle
    always_comb begin
      for (int k = 0; k < SlotsPerCycle; k++) begin
        logic [OccW:0] end_slot;
        end_slot = (OccW + 1)'(k) + (OccW + 1)'(pick_occ[i]);
        start_allowed[k] = timing_pack_legal_s3[i][k] && (end_slot <= (OccW + 1)'(SlotsPerCycle));
      end
    end

    assign blocked = (pick_kind[i] == KIND_NONE) || !occ_loaded_q ||
        ((placed_before & pick_clash[i]) != '0);

    // The ACT pick's run is worked out for every start slot of the CAS pick and
    // for no CAS placed, and the CAS pick only selects it. Entry SlotsPerCycle
    // stands for no CAS placed.
    if (i == PICK_ACT) begin : g_run_select
      run_t [SlotsPerCycle:0] run_at;

      always_comb begin
        for (int s = 0; s <= SlotsPerCycle; s++) begin
          slot_mask_t used;
          used = (s < SlotsPerCycle) ? pick_fill[PICK_CAS] << s : '0;
          run_at[s] = first_run(start_allowed, pick_fill[i], used);
        end

        run = g_place[PICK_CAS].fit ? '0 : run_at[SlotsPerCycle];
        for (int s = 0; s < SlotsPerCycle; s++) begin
          if (!g_place[PICK_CAS].blocked && g_place[PICK_CAS].first[s]) run |= run_at[s];
        end
      end
    end else begin : g_run
      assign run = first_run(start_allowed, pick_fill[i], used_before);
    end

    // The maintenance pick's run only gives its start
    /* verilator lint_off UNUSEDSIGNAL */
    slot_mask_t taken;
    /* verilator lint_on UNUSEDSIGNAL */

    assign first = run.first;
    assign taken = run.taken;
    assign slot  = run.slot;

    if (i == PICK_MAINT) begin : g_fit_fast
      assign fit = maint_fit_fast;
    end else begin : g_fit
      assign fit = !blocked && (first != '0);
    end

    if (i + 1 < NumPicks) begin : g_next
      slot_mask_t                used_after;
      logic       [NumPicks-1:0] placed_after;
      assign used_after   = used_before | (blocked ? '0 : taken);
      assign placed_after = placed_before | (NumPicks'(fit) << i);
    end

    assign placed[i] = fit && sched_pack_pick_s3[i].valid;
    assign placed_slot[i] = slot;
  end

  // Report to the timing engine and the scheduler
  always_comb begin
    for (int i = 0; i < NumPicks; i++) begin
      pack_issue_s3[i].valid = placed[i];
      pack_issue_s3[i].cmd   = sched_pack_pick_s3[i].cmd;
      pack_issue_s3[i].bg    = sched_pack_pick_s3[i].bg;
      pack_issue_s3[i].ba    = sched_pack_pick_s3[i].ba;
      pack_issue_s3[i].row   = sched_pack_pick_s3[i].addr;
      pack_issue_s3[i].ap    = sched_pack_pick_s3[i].ap;
      pack_issue_s3[i].slot  = placed_slot[i];
    end
  end

  // Slot registers
  // Every slot has a register of its own, and only its valid bit is reset. A
  // reset reaches the flops at slightly different times, and a shared decode
  // behind reset flops could then move a pick to another slot or merge two picks
  // while it spreads. With one valid flop per slot, a slot shows its whole command
  // or nothing, so the PHY, which this reset does not reach, never sees a command
  // that was not placed.
  localparam int unsigned SlotFieldW = $bits(cmb_slot_t) - 1;

  logic [     NumPicks-1:0][SlotsPerCycle-1:0] pick_start;
  logic [SlotsPerCycle-1:0]                    slot_valid_d;
  logic [SlotsPerCycle-1:0]                    slot_valid_q;
  logic [SlotsPerCycle-1:0][   SlotFieldW-1:0] slot_field_d;
  logic [SlotsPerCycle-1:0][   SlotFieldW-1:0] slot_field_q;

  for (genvar i = 0; i < NumPicks; i++) begin : g_start
    assign pick_start[i] = g_place[i].blocked ? '0 : g_place[i].first;
  end

  // Picks that are not blocked never share a slot, so the fields are ORed
  always_comb begin
    slot_valid_d = '0;
    slot_field_d = '0;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      for (int i = 0; i < NumPicks; i++) begin
        if (pick_start[i][k]) begin
          slot_valid_d[k] |= sched_pack_pick_s3[i].valid;
          slot_field_d[k] |= sched_pack_pick_s3[i][SlotFieldW-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    slot_field_q <= slot_field_d;
  end

  always_comb begin
    for (int k = 0; k < SlotsPerCycle; k++) begin
      phy_slot_q[k] = cmb_slot_t'({slot_valid_q[k], slot_field_q[k]});
    end
  end

endmodule
