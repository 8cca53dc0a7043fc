// Scheduler readiness of the timing engine. Every counter is compared at the last
// start slot that still fits its command, the CAS counters and bank waits in the
// cycle where a pick made from this readiness would be placed and the rest in the
// current cycle, and the per-bank results are
// combined with the bank group and subchannel ones into the vectors that stage
// one of the scheduler looks up. It also gives the bank summaries that refresh,
// self-refresh and the all-bank precharges wait for.
module cmb_timing_ready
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
    input logic                               awake,
    input logic [NumBanks-1:0]                bank_open_q,
    input logic [NumBanks-1:0][BankWaitW-1:0] bank_wait_q,
    input logic [NumBanks-1:0]                bank_zero_q,
    input logic [NumBanks-1:0]                bank_cas_seen_q,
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
    input logic [  TimRcW-1:0]                span_rcd_margin_q,
    input logic [  SlotIdxW:0]                fit_act_q,
    input logic [  SlotIdxW:0]                fit_rd_q,
    input logic [  SlotIdxW:0]                fit_wr_q,
    input logic [  SlotIdxW:0]                fit_pre_q,
    input logic [  SlotIdxW:0]                fit_refab_q,
    input logic [  SlotIdxW:0]                fit_refsb_q,

    output logic [NumBanks-1:0] bank_rcd_ok,
    output logic [   NumBa-1:0] ba_idle,
    output logic [   NumBa-1:0] ba_pre_idle,
    output logic                all_idle,
    output logic                all_pre_idle,

    output cmb_bank_ready_t timing_sched_ready
);

  typedef logic [SpanW-1:0] span_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;

  typedef struct packed {
    logic      possible;
    slot_idx_t slot;
  } fit_t;

  function automatic logic fits(span_t left, fit_t fit);
    return fit.possible && (left[SpanW-1:SlotIdxW] == '0) && (left[SlotIdxW-1:0] <= fit.slot);
  endfunction

  function automatic fit_t earlier_fit(fit_t a, fit_t b);
    return (b.possible && (!a.possible || (b.slot < a.slot))) ? b : a;
  endfunction

  // Stage one's vectors are picked in the next cycle and placed in the one after,
  // so the CAS counters and the bank waits are compared two cycles ahead. tRCD
  // looks one cycle ahead only, because the packer takes it from the exact flag
  // of the cycle before placement. The ACT counters of the bank group and the
  // subchannel stay exact, since the ACTs placed in between move them. A pick
  // that a command placed in between has made early is withheld by the packer.
  localparam span_t PickAhead = span_t'(2 * SlotsPerCycle);
  localparam span_t RcdAhead = span_t'(SlotsPerCycle);

  function automatic span_t ahead(span_t left, span_t by);
    return (left > by) ? left - by : '0;
  endfunction

  fit_t fit_act;
  fit_t fit_rd;
  fit_t fit_wr;
  fit_t fit_pre;
  fit_t fit_refab;
  fit_t fit_refsb;

  assign fit_act   = fit_act_q;
  assign fit_rd    = fit_rd_q;
  assign fit_wr    = fit_wr_q;
  assign fit_pre   = fit_pre_q;
  assign fit_refab = fit_refab_q;
  assign fit_refsb = fit_refsb_q;

  // Bank summaries
  // Refresh, self-refresh and the all-bank or same-bank precharges wait until the
  // bank counters they cover are zero, which costs at most a cycle against an exact
  // slot. The zero flags are registered with the bank waits.
  logic [NumBanks-1:0] bank_zero;

  assign bank_zero = bank_zero_q;

  always_comb begin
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

  // The bank counters are compared once, at the earlier of the two last start
  // slots of the commands they gate. Readiness is a hint, and the packer places
  // a command that fits later than that. At the later of the two slots, the
  // look-ahead would pick an ACT whose tRP ends past its own last start slot,
  // and the packer would withhold it and waste the cycle's ACT pick.
  fit_t                 bank_wait_fit;
  fit_t                 bank_rcd_fit;
  span_t                bank_rcd_limit;
  logic  [NumBanks-1:0] bank_wait_ok;
  logic  [NumBanks-1:0] bank_rcd_ahead_ok;

  assign bank_wait_fit  = earlier_fit(fit_act, fit_pre);
  assign bank_rcd_fit   = earlier_fit(fit_rd, fit_wr);
  assign bank_rcd_limit = span_t'(span_rcd_margin_q) + span_t'(bank_rcd_fit.slot);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_wait_ok[b] = fits(ahead(span_t'(bank_wait_q[b]), PickAhead), bank_wait_fit);
      bank_rcd_ok[b]  = bank_rcd_fit.possible &&
          (bank_cas_seen_q[b] || (span_t'(bank_wait_q[b]) <= bank_rcd_limit));
      bank_rcd_ahead_ok[b] = bank_rcd_fit.possible &&
          (bank_cas_seen_q[b] || (span_t'(bank_wait_q[b]) <= bank_rcd_limit + RcdAhead));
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
  logic             refsbrd_act_ok;
  logic             refsbrd_refsb_ok;

  always_comb begin
    for (int g = 0; g < NumBg; g++) begin
      group_act_ok[g] = fits(span_t'(group_act_q[g]), fit_act);
      group_rd_ok[g]  = fits(ahead(span_t'(group_rd_q[g]), PickAhead), fit_rd);
      group_wr_ok[g]  = fits(ahead(span_t'(group_wr_q[g]), PickAhead), fit_wr);
    end
    rfc_refab_ok = 1'b1;
    for (int a = 0; a < NumBa; a++) begin
      rfc_act_ok[a]   = fits(span_t'(rfc_q[a]), fit_act);
      rfc_pre_ok[a]   = fits(span_t'(rfc_q[a]), fit_pre);
      rfc_refsb_ok[a] = fits(span_t'(rfc_q[a]), fit_refsb);
      rfc_refab_ok &= fits(span_t'(rfc_q[a]), fit_refab);
    end
    sc_act_ok = fits(span_t'(sc_act_q), fit_act) && fits(span_t'(faw_oldest_q), fit_act);
    sc_rd_ok = fits(ahead(span_t'(sc_rd_q), PickAhead), fit_rd);
    sc_wr_ok = fits(ahead(span_t'(sc_wr_q), PickAhead), fit_wr);
    exit_act_ok = fits(span_t'(exit_q), fit_act);
    exit_rd_ok = fits(span_t'(exit_q), fit_rd);
    exit_wr_ok = fits(span_t'(exit_q), fit_wr);
    exit_pre_ok = fits(span_t'(exit_q), fit_pre);
    exit_refab_ok = fits(span_t'(exit_q), fit_refab);
    exit_refsb_ok = fits(span_t'(exit_q), fit_refsb);
    refsbrd_act_ok = fits(span_t'(refsbrd_q), fit_act);
    refsbrd_refsb_ok = fits(span_t'(refsbrd_q), fit_refsb);

    timing_sched_ready.open = bank_open_q;
    for (int b = 0; b < NumBanks; b++) begin
      logic [BgW-1:0] bg;
      logic [BaW-1:0] ba;
      bg = BgW'(b / NumBa);
      ba = BaW'(b % NumBa);
      timing_sched_ready.act_ok[b] = awake && !bank_open_q[b] && bank_wait_ok[b] &&
          group_act_ok[bg] && sc_act_ok && rfc_act_ok[ba] && exit_act_ok && refsbrd_act_ok;
      timing_sched_ready.rd_ok[b] = awake && bank_open_q[b] && bank_rcd_ahead_ok[b] &&
          group_rd_ok[bg] && sc_rd_ok && exit_rd_ok;
      timing_sched_ready.wr_ok[b] = awake && bank_open_q[b] && bank_rcd_ahead_ok[b] &&
          group_wr_ok[bg] && sc_wr_ok && exit_wr_ok;
      timing_sched_ready.pre_ok[b] = awake && bank_wait_ok[b] && rfc_pre_ok[ba] && exit_pre_ok;
    end
    timing_sched_ready.refab_ok = awake && all_idle && rfc_refab_ok && exit_refab_ok;
    for (int a = 0; a < NumBa; a++) begin
      timing_sched_ready.refsb_ok[a] = awake && ba_idle[a] && rfc_refsb_ok[a] && exit_refsb_ok &&
          refsbrd_refsb_ok;
    end
  end

endmodule
