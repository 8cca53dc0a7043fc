// Assertions of the patrol scrubber
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module cmb_scrub_chk
  import cmb_pkg::*;
#(
    parameter int unsigned NumSc = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input cmb_cfg_t                       cfg,
    input cmb_port_req_t [     NumSc-1:0] scrub_arb_req,
    input logic          [     NumSc-1:0] scrub_arb_valid,
    input logic          [     NumSc-1:0] arb_scrub_ready,
    input logic          [ LineAddrW-1:0] scrub_regs_addr,
    input logic          [ScrubPassW-1:0] scrub_regs_pass
);

  cmb_map_addr_t line_addr;
  logic          accept;
  logic          accept_q;
  logic          offer;

  // Reference subchannel from the full address map
  cmb_addr_map u_ref_map (
      .cfg           (cfg),
      .split_map_line(scrub_regs_addr),
      .map_split_addr(line_addr)
  );

  assign offer  = |scrub_arb_valid;
  assign accept = |(scrub_arb_valid & arb_scrub_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_q <= 1'b0;
    else accept_q <= accept;
  end

  a_one_subchannel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(scrub_arb_valid));

  a_mapped_subchannel :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> scrub_arb_valid[line_addr.sc]);

  a_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer |-> ({1'b0, scrub_regs_addr} < cfg.capacity) && !line_addr.out_of_range);

  for (genvar s = 0; s < NumSc; s++) begin : g_sc
    a_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        scrub_arb_valid[s] |-> scrub_arb_req[s].scrub && scrub_arb_req[s].write &&
        scrub_arb_req[s].partial && (scrub_arb_req[s].qos == '0) &&
        (scrub_arb_req[s].line == scrub_regs_addr));
  end

  a_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer |-> cfg.scrub_enable && cfg.traffic_enable);

  // Two requests at least two cycles apart
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept_q |-> !offer);

  // The walk moves by one line per accepted request, and a pass ends at line 0
  a_step :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> (scrub_regs_addr == $past(
      scrub_regs_addr
  ) + 1'b1) || ((scrub_regs_addr == '0) && (scrub_regs_pass == $past(
      scrub_regs_pass
  ) + 1'b1)));

  a_pass_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_regs_pass != $past(
      scrub_regs_pass
  ) |-> $past(
      accept
  ) && (scrub_regs_addr == '0));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind cmb_scrub cmb_scrub_chk #(
    .NumSc(NumSc)
) u_scrub_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .scrub_arb_req  (scrub_arb_req),
    .scrub_arb_valid(scrub_arb_valid),
    .arb_scrub_ready(arb_scrub_ready),
    .scrub_regs_addr(scrub_regs_addr),
    .scrub_regs_pass(scrub_regs_pass)
);
