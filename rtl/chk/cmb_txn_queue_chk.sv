// Assertions of a transaction queue
module cmb_txn_queue_chk
  import cmb_pkg::*;
#(
    parameter int unsigned Depth = 32
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            sched_queue_ins_valid,
    input logic [QueueIdxW-1:0]            ins_idx,
    input logic [    Depth-1:0]            sched_queue_free,
    input logic [    Depth-1:0]            valid,
    input logic [  QueueIdxW:0]            count_q,
    input logic [    Depth-1:0][Depth-1:0] older
);

  // Occupancy matches the valid bits
  logic [QueueIdxW:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int e = 0; e < Depth; e++) valid_count += (QueueIdxW + 1)'(valid[e]);
  end

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == valid_count);

  // Insertion only into a free entry, release only of a held one
  a_ins_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_queue_ins_valid |-> !valid[ins_idx[$clog2(
      Depth
  )-1:0]] && count_q < (QueueIdxW + 1)'(Depth));
  a_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_queue_free & ~valid) == '0);

  // Valid entries are in a strict total order: their counts of older valid
  // entries are all different
  logic order_ok;

  always_comb begin
    logic [Depth-1:0] seen;
    seen = '0;
    order_ok = 1'b1;
    for (int e = 0; e < Depth; e++) begin
      int unsigned rank;
      rank = 0;
      if (valid[e]) begin
        for (int o = 0; o < Depth; o++) rank += int'(valid[o] && older[o][e]);
        if (seen[rank]) order_ok = 1'b0;
        seen[rank] = 1'b1;
      end
      if (older[e][e]) order_ok = 1'b0;
    end
  end

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  // A new entry is younger than every valid one
  for (genvar e = 0; e < Depth; e++) begin : g_new
    a_new_youngest :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_queue_ins_valid && ins_idx == QueueIdxW'(e) |=> (older[e] & valid) == '0);
  end

endmodule

bind cmb_txn_queue cmb_txn_queue_chk #(
    .Depth(Depth)
) u_txn_queue_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_queue_ins_valid(sched_queue_ins_valid),
    .ins_idx              (ins_idx),
    .sched_queue_free     (sched_queue_free),
    .valid                (valid),
    .count_q              (count_q),
    .older                (older)
);
