// Timing register values of the timing engine, in tCK and registered once. The
// registers may only change while the controller is held or in self-refresh, so
// the extra cycle is never seen, and it keeps the sums and compares of the
// derived spans out of the cycle that places and times the commands.
module cmb_timing_spans
  import cmb_pkg::*;
#(
    parameter int unsigned SpanW = 12
) (
    input logic     clk,
    input logic     rst_n,
    // Only the timings and slot occupancies are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              spans_loaded_q,
    output logic [ SpanW-1:0] span_rp_q,
    output logic [ SpanW-1:0] span_ras_q,
    output logic [TimRcW-1:0] span_rcd_margin_q,
    output logic [ SpanW-1:0] span_rrd_s_q,
    output logic [ SpanW-1:0] span_rrd_l_q,
    output logic [ SpanW-1:0] span_ccd_s_q,
    output logic [ SpanW-1:0] span_ccd_l_q,
    output logic [ SpanW-1:0] span_faw_q,
    output logic [ SpanW-1:0] span_rtp_q,
    output logic [ SpanW-1:0] span_rtw_q,
    output logic [ SpanW-1:0] span_rfc_ab_q,
    output logic [ SpanW-1:0] span_rfc_sb_q,
    output logic [ SpanW-1:0] span_xs_q,
    output logic [ SpanW-1:0] span_xp_q,
    output logic [ SpanW-1:0] span_refsbrd_q,
    output logic [ SpanW-1:0] span_wr_recovery_q,
    output logic [ SpanW-1:0] span_wr_to_rd_l_q,
    output logic [ SpanW-1:0] span_wr_to_rd_s_q,
    output logic [ SpanW-1:0] span_rtp_rp_q,
    output logic [ SpanW-1:0] span_wr_recovery_rp_q,

    // Last start slot that leaves room for each command, with whether one fits
    output logic [SlotIdxW:0] fit_act_q,
    output logic [SlotIdxW:0] fit_rd_q,
    output logic [SlotIdxW:0] fit_wr_q,
    output logic [SlotIdxW:0] fit_pre_q,
    output logic [SlotIdxW:0] fit_refab_q,
    output logic [SlotIdxW:0] fit_refsb_q
);

  typedef logic [SpanW-1:0] span_t;

  function automatic span_t later(span_t a, span_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [SlotIdxW:0] fit_of(logic [OccW-1:0] occ);
    logic [OccW-1:0] slots;
    slots = (occ == '0) ? OccW'(1) : occ;
    return {slots <= OccW'(SlotsPerCycle), SlotIdxW'(OccW'(SlotsPerCycle) - slots)};
  endfunction

  span_t rcd;
  span_t rp;
  span_t ras;
  span_t rtp;
  span_t wr_recovery;

  assign rcd = span_t'(cfg.tim.rcd);
  assign rp = span_t'(cfg.tim.rp);
  assign rtp = span_t'(cfg.tim.rtp);
  assign wr_recovery = span_t'(cfg.tim.cwl) + span_t'(BurstTck) + span_t'(cfg.tim.wr);

  // The bank counter does not remember the ACT once the bank is closed, so tRC is
  // folded into the earliest PRE: with tRAS raised to tRC - tRP, PRE + tRP can never
  // come before ACT + tRC. DDR5 defines tRC as tRAS + tRP and tRCD below tRAS, where
  // neither raise changes anything.
  assign ras = later(
      later(
          span_t'(cfg.tim.ras), rcd
      ),
      (cfg.tim.rc > TimRcW'(cfg.tim.rp)) ? span_t'(cfg.tim.rc) - rp : '0
  );

  // The spans are copies of registers and are loaded in every cycle, so they have
  // no reset. Nothing reads them before spans_loaded_q has risen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spans_loaded_q <= 1'b0;
    else spans_loaded_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    span_rp_q             <= rp;
    span_ras_q            <= ras;
    // Until the first CAS after an ACT the bank counter still runs down from
    // that ACT, so tRCD has passed once it is at most this far from zero
    span_rcd_margin_q     <= TimRcW'(ras - rcd);
    span_rrd_s_q          <= span_t'(cfg.tim.rrd_s);
    span_rrd_l_q          <= span_t'(cfg.tim.rrd_l);
    span_ccd_s_q          <= span_t'(cfg.tim.ccd_s);
    span_ccd_l_q          <= span_t'(cfg.tim.ccd_l);
    span_faw_q            <= span_t'(cfg.tim.faw);
    span_rtp_q            <= rtp;
    span_rtw_q            <= span_t'(cfg.tim.rtw);
    span_rfc_ab_q         <= span_t'(cfg.tim.rfc_ab);
    span_rfc_sb_q         <= span_t'(cfg.tim.rfc_sb);
    span_xs_q             <= span_t'(cfg.tim.xs);
    span_xp_q             <= span_t'(cfg.tim.xp);
    span_refsbrd_q        <= span_t'(cfg.tim.refsbrd);
    span_wr_recovery_q    <= wr_recovery;
    span_wr_to_rd_l_q     <= span_t'(cfg.tim.cwl) + span_t'(BurstTck) + span_t'(cfg.tim.wtr_l);
    span_wr_to_rd_s_q     <= span_t'(cfg.tim.cwl) + span_t'(BurstTck) + span_t'(cfg.tim.wtr_s);
    span_rtp_rp_q         <= rtp + rp;
    span_wr_recovery_rp_q <= wr_recovery + rp;
    fit_act_q             <= fit_of(cfg.occ[CMD_ACT]);
    fit_rd_q              <= fit_of(cfg.occ[CMD_RD]);
    fit_wr_q              <= fit_of(cfg.occ[CMD_WR]);
    fit_pre_q             <= fit_of(cfg.occ[CMD_PRE]);
    fit_refab_q           <= fit_of(cfg.occ[CMD_REFAB]);
    fit_refsb_q           <= fit_of(cfg.occ[CMD_REFSB]);
  end

endmodule
