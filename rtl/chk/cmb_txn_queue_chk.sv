// Assertions of a transaction queue

// The checker reads the address fields of the entries only.
/* verilator lint_off UNUSEDSIGNAL */
module cmb_txn_queue_chk
  import cmb_pkg::*;
#(
    parameter int unsigned Depth  = 32,
    parameter int unsigned NumReq = 1,
    parameter bit          Write  = 1'b0
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        sched_queue_ins_valid,
    input logic             [QueueIdxW-1:0]            ins_idx,
    input logic             [    Depth-1:0]            sched_queue_free,
    input logic             [    Depth-1:0]            valid,
    input logic             [  QueueIdxW:0]            count_q,
    input logic             [    Depth-1:0][Depth-1:0] older,
    input cmb_queue_entry_t                            ins_entry,
    input cmb_queue_entry_t [    Depth-1:0]            entry_q,
    input logic             [   NumReq-1:0][Depth-1:0] oldest_req,
    input logic             [   NumReq-1:0][Depth-1:0] oldest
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

  // Reference occupancy, contents and insertion order
  localparam int unsigned IdxW = $clog2(Depth);

  typedef struct packed {
    logic [BgW-1:0]      bg;
    logic [BaW-1:0]      ba;
    logic [RowW-1:0]     row;
    logic [ColLineW-1:0] col;
  } line_t;

  // The read queue keeps no column
  function automatic line_t line_of(cmb_queue_entry_t entry);
    line_t line;
    line.bg  = entry.bg;
    line.ba  = entry.ba;
    line.row = entry.row;
    line.col = Write ? entry.col : '0;
    return line;
  endfunction

  logic  [Depth-1:0]            ref_valid_q;
  line_t [Depth-1:0]            ref_req_q;
  logic  [Depth-1:0][Depth-1:0] ref_before_q;
  logic  [ IdxW-1:0]            ins_slot;

  assign ins_slot = ins_idx[IdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q  <= '0;
      ref_req_q    <= '0;
      ref_before_q <= '0;
    end else begin
      ref_valid_q <= ref_valid_q & ~sched_queue_free;
      if (sched_queue_ins_valid) begin
        ref_valid_q[ins_slot] <= 1'b1;
        ref_req_q[ins_slot]   <= line_of(ins_entry);
        for (int i = 0; i < Depth; i++) begin
          ref_before_q[i][ins_slot] <= ref_valid_q[i] && !sched_queue_free[i] && (i != int'(ins_slot));
          ref_before_q[ins_slot][i] <= 1'b0;
        end
      end
    end
  end

  logic              contents_ok;
  logic              order_transitive;
  logic              order_matches;
  logic [NumReq-1:0] oldest_ok;

  always_comb begin
    contents_ok      = 1'b1;
    order_transitive = 1'b1;
    order_matches    = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (valid[i] && line_of(entry_q[i]) != ref_req_q[i]) contents_ok = 1'b0;
      for (int j = 0; j < Depth; j++) begin
        if (i != j && valid[i] && valid[j]) begin
          if (older[i][j] != ref_before_q[i][j]) order_matches = 1'b0;
          for (int k = 0; k < Depth; k++) begin
            if (valid[k] && older[i][j] && older[j][k] && !older[i][k]) order_transitive = 1'b0;
          end
        end
      end
    end

    // The oldest of a request vector over valid entries has no older requester
    for (int r = 0; r < NumReq; r++) begin
      oldest_ok[r] = 1'b1;
      if ((oldest_req[r] & ~valid) == '0) begin
        if ((oldest_req[r] != '0) != $onehot(oldest[r])) oldest_ok[r] = 1'b0;
        if ((oldest[r] & ~oldest_req[r]) != '0) oldest_ok[r] = 1'b0;
        for (int e = 0; e < Depth; e++) begin
          for (int o = 0; o < Depth; o++) begin
            if (oldest[r][e] && oldest_req[r][o] && ref_before_q[o][e]) oldest_ok[r] = 1'b0;
          end
        end
      end
    end
  end

  a_no_loss_no_dup :
  assert property (@(posedge clk) disable iff (!rst_n) valid == ref_valid_q);
  a_contents_kept :
  assert property (@(posedge clk) disable iff (!rst_n) contents_ok);
  a_age_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) order_transitive);
  a_age_insertion_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_matches);
  a_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_ok == '1);

endmodule

bind cmb_txn_queue cmb_txn_queue_chk #(
    .Depth (Depth),
    .NumReq(NumReq),
    .Write (Write)
) u_txn_queue_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_queue_ins_valid(sched_queue_ins_valid),
    .ins_idx              (ins_idx),
    .sched_queue_free     (sched_queue_free),
    .valid                (valid),
    .count_q              (count_q),
    .older                (older),
    .ins_entry            (sched_queue_ins_entry),
    .entry_q              (entry_q),
    .oldest_req           (sched_queue_oldest_req),
    .oldest               (queue_sched_oldest)
);
