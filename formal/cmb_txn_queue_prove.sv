// Formal harness of one transaction queue at a small depth
module cmb_txn_queue_prove
  import cmb_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk,

    input logic                                            ins_valid,
    input cmb_queue_entry_t                                ins_entry,
    input logic             [    Depth-1:0]                free,
    input logic             [          1:0]                done_valid,
    input logic             [          1:0][QueueIdxW-1:0] done_idx,
    input logic             [    Depth-1:0]                latest_clear,
    input logic             [ NumPicks-1:0]                placed,
    input logic             [ NumPicks-1:0][    BankW-1:0] pick_bank,
    input logic             [ NumPicks-1:0]                pick_act,
    input logic             [ NumPicks-1:0]                pick_close_bank,
    input logic             [ NumPicks-1:0]                pick_close_index,
    input logic             [ NumPicks-1:0]                pick_close_all,
    input logic             [     RowW-1:0]                act_row,
    input logic                                            mbuf_set,
    input logic             [QueueIdxW-1:0]                mbuf_idx,
    input logic             [MergeBufW-1:0]                mbuf_buf,
    input logic             [          1:0][    Depth-1:0] oldest_req
);

  localparam int unsigned IdxW = $clog2(Depth);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic             [QueueIdxW-1:0]            ins_idx;
  logic             [          1:0][Depth-1:0] oldest;
  cmb_queue_entry_t [    Depth-1:0]            entry;
  logic             [    Depth-1:0]            valid;
  logic             [  QueueIdxW:0]            count;

  cmb_txn_queue #(
      .Depth (Depth),
      .NumReq(2),
      .Write (1'b1)
  ) u_queue (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_queue_ins_valid       (ins_valid),
      .sched_queue_ins_entry       (ins_entry),
      .queue_sched_ins_idx         (ins_idx),
      .sched_queue_free            (free),
      .sched_queue_done_valid      (done_valid),
      .sched_queue_done_idx        (done_idx),
      .sched_queue_latest_clear    (latest_clear),
      .sched_queue_placed          (placed),
      .sched_queue_pick_bank       (pick_bank),
      .sched_queue_pick_act        (pick_act),
      .sched_queue_pick_close_bank (pick_close_bank),
      .sched_queue_pick_close_index(pick_close_index),
      .sched_queue_pick_close_all  (pick_close_all),
      .sched_queue_act_row         (act_row),
      .sched_queue_mbuf_set        (mbuf_set),
      .sched_queue_mbuf_idx        (mbuf_idx),
      .sched_queue_mbuf_buf        (mbuf_buf),
      .sched_queue_oldest_req      (oldest_req),
      .queue_sched_oldest          (oldest),
      .queue_sched_entry           (entry),
      .queue_sched_valid           (valid),
      .queue_sched_count           (count)
  );

  // Legal use: insert only with room, release only held entries
  always_comb begin
    if (rst_n) begin
      assume (!ins_valid || !(&valid));
      assume ((free & ~valid) == '0);
    end
  end

  // Reference occupancy, contents and insertion order
  logic             [Depth-1:0]            ref_valid_q;
  cmb_queue_entry_t [Depth-1:0]            ref_req_q;
  logic             [Depth-1:0][Depth-1:0] ref_before_q;
  logic             [ IdxW-1:0]            slot;

  assign slot = ins_idx[IdxW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid_q  <= '0;
      ref_before_q <= '0;
    end else begin
      ref_valid_q <= ref_valid_q & ~free;
      if (ins_valid) begin
        ref_valid_q[slot] <= 1'b1;
        ref_req_q[slot]   <= ins_entry;
        for (int i = 0; i < Depth; i++) begin
          ref_before_q[i][slot] <= ref_valid_q[i] && !free[i] && (i != int'(slot));
          ref_before_q[slot][i] <= 1'b0;
        end
      end
    end
  end

  // Queue properties
  logic [QueueIdxW:0] valid_count;
  logic               order_total;
  logic               order_transitive;
  logic               order_matches;
  logic [        1:0] oldest_ok;
  logic               contents_ok;

  always_comb begin
    valid_count = '0;
    for (int e = 0; e < Depth; e++) valid_count += (QueueIdxW + 1)'(valid[e]);

    contents_ok = 1'b1;
    for (int e = 0; e < Depth; e++) begin
      if (valid[e] && {entry[e].bg, entry[e].ba, entry[e].row, entry[e].col} !=
          {ref_req_q[e].bg, ref_req_q[e].ba, ref_req_q[e].row, ref_req_q[e].col}) begin
        contents_ok = 1'b0;
      end
    end

    order_total      = 1'b1;
    order_transitive = 1'b1;
    order_matches    = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (u_queue.older[i][i]) order_total = 1'b0;
      for (int j = 0; j < Depth; j++) begin
        if (i != j && valid[i] && valid[j]) begin
          if (u_queue.older[i][j] == u_queue.older[j][i]) order_total = 1'b0;
          if (u_queue.older[i][j] != ref_before_q[i][j]) order_matches = 1'b0;
          for (int k = 0; k < Depth; k++) begin
            if (valid[k] && u_queue.older[i][j] && u_queue.older[j][k] && !u_queue.older[i][k])
              order_transitive = 1'b0;
          end
        end
      end
    end

    // The oldest of a request vector is its one entry with no older requester
    for (int r = 0; r < 2; r++) begin
      oldest_ok[r] = 1'b1;
      if ((oldest_req[r] & ~valid) == '0) begin
        if ((oldest_req[r] != '0) != (oldest[r] != '0 && (oldest[r] & (oldest[r] - 1'b1)) == '0))
          oldest_ok[r] = 1'b0;
        if ((oldest[r] & ~oldest_req[r]) != '0) oldest_ok[r] = 1'b0;
        for (int e = 0; e < Depth; e++) begin
          for (int o = 0; o < Depth; o++) begin
            if (oldest[r][e] && oldest_req[r][o] && ref_before_q[o][e]) oldest_ok[r] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_ins_into_free : assert (!ins_valid || !ref_valid_q[slot]);
      a_no_loss_no_dup : assert (valid == ref_valid_q);
      a_count : assert (count == valid_count);
      a_contents_kept : assert (contents_ok);
      a_age_strict_total : assert (order_total);
      a_age_transitive : assert (order_transitive);
      a_age_insertion_order : assert (order_matches);
      a_oldest : assert (&oldest_ok);
    end
  end

endmodule
