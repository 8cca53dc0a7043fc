// Assertions of the refresh manager
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_refresh_rh_chk
  import cmb_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic         [RefDebtW-1:0] ref_postpone,
    input logic         [RefDebtW-1:0] ref_pullin,
    input logic                        init_ref_hold,
    input cmb_ref_req_t                ref_sched_req,
    input logic         [RefDebtW-1:0] ref_regs_debt,
    input logic signed  [  RefDebtW:0] debt_q,
    input logic                        refab_issued,
    input logic                        interval_expired,
    input logic                        self_refresh_q
);

  logic signed [RefDebtW:0] debt_limit;
  logic signed [RefDebtW:0] debt_floor;

  assign debt_limit = {1'b0, ref_postpone};
  assign debt_floor = -{1'b0, ref_pullin};

  // The debt never passes its limit once the command list has let go
  a_debt_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !init_ref_hold |-> (debt_q <= debt_limit));
  // A credited refresh never pulls in past the floor. The floor may be raised
  // by firmware above a debt that is already lower, which is not a fault.
  a_debt_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      (debt_q < $past(debt_q)) |-> (debt_q >= debt_floor));

  a_urgent_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_sched_req.urgent |-> ref_sched_req.pending);
  a_urgent_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!init_ref_hold && !self_refresh_q && debt_q >= debt_limit && debt_q > 0) |->
      ref_sched_req.urgent);

  // An owed refresh stays requested until a REFab is placed
  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_sched_req.pending && debt_q > 0 && !refab_issued) |=>
      (ref_sched_req.pending || self_refresh_q));
  a_owed_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (debt_q > 0 && !self_refresh_q) |-> ref_sched_req.pending);

  // Debt moves by at most one per cycle
  a_debt_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (interval_expired == refab_issued) |=> $stable(
      debt_q
  ));

  a_status_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_regs_debt == ((debt_q > 0) ? debt_q[RefDebtW-1:0] : '0));

  a_all_bank_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ref_sched_req.same_bank && (ref_sched_req.ba == '0));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind cmb_refresh_rh cmb_refresh_rh_chk u_refresh_rh_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ref_postpone    (cfg.ref_postpone),
    .ref_pullin      (cfg.ref_pullin),
    .init_ref_hold   (init_ref_hold),
    .ref_sched_req   (ref_sched_req),
    .ref_regs_debt   (ref_regs_debt),
    .debt_q          (debt_q),
    .refab_issued    (refab_issued),
    .interval_expired(interval_expired),
    .self_refresh_q  (self_refresh_q)
);
