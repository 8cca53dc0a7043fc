// Assertions of the port arbiter
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_port_arb_chk
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts   = 4,
    parameter int unsigned QueueDepth = 32
) (
    input logic                         clk,
    input logic                         rst_n,
    input cmb_port_req_t [NumPorts-1:0] port_arb_rd_req,
    input logic          [NumPorts-1:0] port_arb_rd_valid,
    input logic          [NumPorts-1:0] arb_port_rd_ready,
    input cmb_port_req_t [NumPorts-1:0] port_arb_wr_req,
    input logic          [NumPorts-1:0] port_arb_wr_valid,
    input logic          [NumPorts-1:0] arb_port_wr_ready,
    input cmb_port_req_t                dp_arb_scrub_req,
    input logic                         dp_arb_scrub_valid,
    input logic                         arb_dp_scrub_ready,
    input logic          [ QueueIdxW:0] sched_arb_rd_free,
    input logic          [ QueueIdxW:0] sched_arb_wr_free,
    input cmb_line_req_t                arb_sched_ins_req_s2,
    input logic                         arb_sched_ins_valid_s2
);

  localparam int unsigned NumReq = 2 * NumPorts + 1;

  logic          [NumReq-1:0] ready_all;
  logic          [NumReq-1:0] valid_all;
  logic          [NumReq-1:0] eligible;
  cmb_port_req_t              granted_req;
  cmb_port_req_t              inserted_fields;

  always_comb begin
    granted_req = '0;
    for (int p = 0; p < NumPorts; p++) begin
      ready_all[2*p] = arb_port_rd_ready[p];
      ready_all[2*p+1] = arb_port_wr_ready[p];
      valid_all[2*p] = port_arb_rd_valid[p];
      valid_all[2*p+1] = port_arb_wr_valid[p];
      eligible[2*p] = port_arb_rd_valid[p] && (sched_arb_rd_free != '0);
      eligible[2*p+1]  = port_arb_wr_valid[p] && (sched_arb_wr_free != '0) &&
          (!port_arb_wr_req[p].partial || (sched_arb_rd_free != '0));
      if (arb_port_rd_ready[p]) granted_req = port_arb_rd_req[p];
      if (arb_port_wr_ready[p]) granted_req = port_arb_wr_req[p];
    end
    ready_all[NumReq-1] = arb_dp_scrub_ready;
    valid_all[NumReq-1] = dp_arb_scrub_valid;
    eligible[NumReq-1]  = dp_arb_scrub_valid && (sched_arb_rd_free != '0) &&
        (sched_arb_wr_free != '0);
    if (arb_dp_scrub_ready) granted_req = dp_arb_scrub_req;
  end

  // One pop per cycle, only of a head that may go
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ready_all));
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (ready_all & ~eligible) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible != '0) |-> (ready_all != '0));
  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_arb_rd_free <= (QueueIdxW + 1)'(QueueDepth)) &&
      (sched_arb_wr_free <= (QueueIdxW + 1)'(QueueDepth)));

  // The grant is what reaches the queue a cycle later
  a_insert_valid :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (arb_sched_ins_valid_s2 == $past(
      ready_all != '0
  )));
  // Everything but the address, which the mapper rewrites
  always_comb begin
    inserted_fields            = '0;
    inserted_fields.port       = arb_sched_ins_req_s2.port;
    inserted_fields.write      = arb_sched_ins_req_s2.write;
    inserted_fields.partial    = arb_sched_ins_req_s2.partial;
    inserted_fields.scrub      = arb_sched_ins_req_s2.scrub;
    inserted_fields.wbuf       = arb_sched_ins_req_s2.wbuf;
    inserted_fields.strobe_idx = arb_sched_ins_req_s2.strobe_idx;
    inserted_fields.rslot      = arb_sched_ins_req_s2.rslot;
    inserted_fields.qos        = arb_sched_ins_req_s2.qos;
  end

  a_insert_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ready_all != '0) |=> (inserted_fields == $past(
      {granted_req[$bits(cmb_port_req_t)-1:LineAddrW], LineAddrW'(0)}
  )));

  // Round-robin bound: a head that stays eligible wins within one turn
  logic [NumReq-1:0][$clog2(NumReq+1)-1:0] passed_over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) passed_over_q <= '0;
    else begin
      for (int r = 0; r < NumReq; r++) begin
        if (eligible[r] && !ready_all[r]) passed_over_q[r] <= passed_over_q[r] + 1'b1;
        else passed_over_q[r] <= '0;
      end
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_req
    a_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) ready_all[r] |-> valid_all[r]);
    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over_q[r] < ($clog2(
        NumReq + 1
    ))'(NumReq));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind cmb_port_arb cmb_port_arb_chk #(
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth)
) u_port_arb_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .port_arb_rd_req       (port_arb_rd_req),
    .port_arb_rd_valid     (port_arb_rd_valid),
    .arb_port_rd_ready     (arb_port_rd_ready),
    .port_arb_wr_req       (port_arb_wr_req),
    .port_arb_wr_valid     (port_arb_wr_valid),
    .arb_port_wr_ready     (arb_port_wr_ready),
    .dp_arb_scrub_req      (dp_arb_scrub_req),
    .dp_arb_scrub_valid    (dp_arb_scrub_valid),
    .arb_dp_scrub_ready    (arb_dp_scrub_ready),
    .sched_arb_rd_free     (sched_arb_rd_free),
    .sched_arb_wr_free     (sched_arb_wr_free),
    .arb_sched_ins_req_s2  (arb_sched_ins_req_s2),
    .arb_sched_ins_valid_s2(arb_sched_ins_valid_s2)
);
