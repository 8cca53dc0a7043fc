// Legal start slots of each pick, for the packer. Each pick's bank is looked up
// in the bank counters and combined with its bank group and subchannel counters
// into a mask of the slots where the command may start. A counter allows every
// slot from its offset on, so the mask is empty or runs up to slot 7.
module cmb_timing_query
  import cmb_pkg::*;
#(
    parameter int unsigned SpanW     = 12,
    parameter int unsigned BankWaitW = 9,
    parameter int unsigned GroupActW = 5,
    parameter int unsigned GroupRdW  = 8,
    parameter int unsigned GroupWrW  = 6,
    parameter int unsigned ScActW    = 5,
    parameter int unsigned ScRdW     = 8,
    parameter int unsigned ScWrW     = 6,
    parameter int unsigned FawW      = 7,
    parameter int unsigned RfcW      = 11,
    parameter int unsigned ExitW     = 11,
    parameter int unsigned RefSbRdW  = 8
) (
    input logic spans_loaded_q,
    input logic awake,

    // The lookups read the command and bank of each pick only
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_slot_t [ NumPicks-1:0] sched_timing_pick_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      cas_own,
    input logic                      act_own,
    input logic                      pre_own,
    input logic      [    BankW-1:0] cas_bank,
    input logic      [    BankW-1:0] act_bank,
    input logic      [    BankW-1:0] pre_bank,

    input logic [NumBanks-1:0]                bank_open_q,
    input logic [NumBanks-1:0]                bank_busy,
    input logic [NumBanks-1:0]                rcd_ready_q,
    input logic [NumBanks-1:0][BankWaitW-1:0] bank_wait_q,
    input logic [   NumBg-1:0][GroupActW-1:0] group_act_q,
    input logic [   NumBg-1:0][ GroupRdW-1:0] group_rd_q,
    input logic [   NumBg-1:0][ GroupWrW-1:0] group_wr_q,
    input logic [  ScActW-1:0]                sc_act_q,
    input logic [   ScRdW-1:0]                sc_rd_q,
    input logic [   ScWrW-1:0]                sc_wr_q,
    input logic [    FawW-1:0]                faw_oldest_q,
    input logic [   NumBa-1:0][     RfcW-1:0] rfc_q,
    input logic [   ExitW-1:0]                exit_q,
    input logic [RefSbRdW-1:0]                refsbrd_q,
    input logic [   NumBa-1:0]                ba_idle,
    input logic [   NumBa-1:0]                ba_pre_idle,
    input logic                               all_idle,
    input logic                               all_pre_idle,

    output logic [NumPicks-1:0][SlotsPerCycle-1:0] timing_pack_legal_s3
);

  typedef logic [SpanW-1:0] span_t;
  typedef logic [SlotsPerCycle-1:0] slot_mask_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;

  // Bit k set when the counter allows a command at slot k
  function automatic slot_mask_t legal_from(span_t left);
    slot_mask_t mask;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      mask[k] = (left[SpanW-1:SlotIdxW] == '0) && (left[SlotIdxW-1:0] <= slot_idx_t'(k));
    end
    return mask;
  endfunction

  // The lookups read the command and bank only
  /* verilator lint_off UNUSEDSIGNAL */
  cmb_slot_t                     cas_pick;
  cmb_slot_t                     act_pick;
  cmb_slot_t                     maint_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cas_pick   = sched_timing_pick_s3[PICK_CAS];
  assign act_pick   = sched_timing_pick_s3[PICK_ACT];
  assign maint_pick = sched_timing_pick_s3[PICK_MAINT];

  // Shared legal-slot masks
  slot_mask_t sc_act_legal;
  slot_mask_t sc_rd_legal;
  slot_mask_t sc_wr_legal;
  slot_mask_t exit_legal;
  slot_mask_t refsbrd_legal;
  slot_mask_t rfc_all_legal;
  slot_mask_t [NumBa-1:0] rfc_legal;

  always_comb begin
    // The fourth newest ACT bounds the next one
    sc_act_legal = legal_from(span_t'(sc_act_q)) & legal_from(span_t'(faw_oldest_q));
    sc_rd_legal = legal_from(span_t'(sc_rd_q));
    sc_wr_legal = legal_from(span_t'(sc_wr_q));
    exit_legal = legal_from(span_t'(exit_q)) & {SlotsPerCycle{spans_loaded_q}};
    refsbrd_legal = legal_from(span_t'(refsbrd_q));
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

  // A CAS goes to an open bank once tRCD is met at every slot. The flag is taken
  // from readiness, which had tRCD met at the last slot of the previous cycle, so
  // the CAS lookup selects one bit. Scheduler picks are never delayed by this,
  // because their readiness is two cycles old.
  logic [NumBanks-1:0] cas_bank_ok;

  assign cas_bank_ok = bank_open_q & ~bank_busy & rcd_ready_q;

  slot_mask_t act_bank_legal;
  slot_mask_t pre_bank_legal;
  slot_mask_t cas_bank_legal;

  always_comb begin
    act_bank_legal = (bank_open_q[act_bank] || bank_busy[act_bank]) ? '0 :
        offset_legal(bank_this_cycle[act_bank], bank_offset[act_bank]);
    pre_bank_legal = bank_busy[pre_bank] ? '0 :
        offset_legal(bank_this_cycle[pre_bank], bank_offset[pre_bank]);
    cas_bank_legal = {SlotsPerCycle{cas_bank_ok[cas_bank]}};
  end

  // Legal start slots of each kind. Every mask is a run up to slot 7, so its
  // first bit is the earliest slot and the packer needs no decode.
  logic [BgW-1:0] act_bg;
  logic [BaW-1:0] act_ba;
  logic [BgW-1:0] cas_bg;
  logic [BaW-1:0] pre_ba;

  assign act_bg = act_bank[BankW-1:BaW];
  assign act_ba = act_bank[BaW-1:0];
  assign cas_bg = cas_bank[BankW-1:BaW];
  assign pre_ba = pre_bank[BaW-1:0];

  slot_mask_t awake_legal;
  slot_mask_t act_legal;
  slot_mask_t rd_legal;
  slot_mask_t wr_legal;
  slot_mask_t pre_legal;
  slot_mask_t prea_legal;
  slot_mask_t refab_legal;
  slot_mask_t mode_legal;
  slot_mask_t presb_legal;
  slot_mask_t refsb_legal;

  always_comb begin
    awake_legal = exit_legal & {SlotsPerCycle{awake}};
    act_legal = act_bank_legal & legal_from(span_t'(group_act_q[act_bg])) & sc_act_legal &
        rfc_legal[act_ba] & refsbrd_legal & awake_legal;
    rd_legal = cas_bank_legal & legal_from(span_t'(group_rd_q[cas_bg])) & sc_rd_legal & awake_legal;
    wr_legal = cas_bank_legal & legal_from(span_t'(group_wr_q[cas_bg])) & sc_wr_legal & awake_legal;
    pre_legal = pre_bank_legal & rfc_legal[pre_ba] & awake_legal;
    prea_legal = {SlotsPerCycle{all_pre_idle}} & rfc_all_legal & awake_legal;
    refab_legal = {SlotsPerCycle{all_idle}} & rfc_all_legal & awake_legal;
    mode_legal = rfc_all_legal & awake_legal;
    presb_legal = {SlotsPerCycle{ba_pre_idle[pre_ba]}} & rfc_legal[pre_ba] & awake_legal;
    refsb_legal = {SlotsPerCycle{ba_idle[maint_pick.ba]}} & rfc_legal[maint_pick.ba] &
        refsbrd_legal & awake_legal;
  end

  always_comb begin
    unique case (cas_pick.cmd)
      CMD_RD:  timing_pack_legal_s3[PICK_CAS] = rd_legal;
      CMD_WR:  timing_pack_legal_s3[PICK_CAS] = wr_legal;
      default: timing_pack_legal_s3[PICK_CAS] = '0;
    endcase

    timing_pack_legal_s3[PICK_ACT] = act_own ? act_legal : '0;

    timing_pack_legal_s3[PICK_PRE] = pre_own ? pre_legal : '0;

    unique case (maint_pick.cmd)
      CMD_ACT: timing_pack_legal_s3[PICK_MAINT] = act_own ? '0 : act_legal;
      CMD_RD: timing_pack_legal_s3[PICK_MAINT] = cas_own ? '0 : rd_legal;
      CMD_WR: timing_pack_legal_s3[PICK_MAINT] = cas_own ? '0 : wr_legal;
      CMD_PRE: timing_pack_legal_s3[PICK_MAINT] = pre_own ? '0 : pre_legal;
      CMD_PREA: timing_pack_legal_s3[PICK_MAINT] = pre_own ? '0 : prea_legal;
      CMD_PRESB: timing_pack_legal_s3[PICK_MAINT] = pre_own ? '0 : presb_legal;
      CMD_REFAB, CMD_RFMAB, CMD_SRE: timing_pack_legal_s3[PICK_MAINT] = refab_legal;
      CMD_REFSB, CMD_RFMSB: timing_pack_legal_s3[PICK_MAINT] = refsb_legal;
      CMD_MRW, CMD_MPC: timing_pack_legal_s3[PICK_MAINT] = mode_legal;
      CMD_PDE: timing_pack_legal_s3[PICK_MAINT] = awake_legal;
      CMD_SRX, CMD_PDX: timing_pack_legal_s3[PICK_MAINT] = exit_legal;
      default: timing_pack_legal_s3[PICK_MAINT] = '0;
    endcase
  end

endmodule
