// One transaction queue of a subchannel scheduler (read or write). Entries sit
// in flops and an age matrix of Depth*(Depth-1)/2 bits orders them, so the
// oldest entry of any request vector is found without a search. The queue
// applies the bookkeeping the scheduler hands it each cycle: insertion, release,
// dependency clear, latest-for-line clear, row-hit update and merge buffer.
// Only the fields of its own kind are stored, the others read as zero.
module cmb_txn_queue
  import cmb_pkg::*;
#(
    parameter int unsigned Depth  = 32,
    parameter int unsigned NumReq = 1,
    parameter bit          Write  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Insertion at the lowest free index
    input  logic                             sched_queue_ins_valid,
    input  cmb_queue_entry_t                 sched_queue_ins_entry,
    output logic             [QueueIdxW-1:0] queue_sched_ins_idx,

    // Release, and the writes whose dependants are cleared
    input logic [Depth-1:0]                sched_queue_free,
    input logic [      1:0]                sched_queue_done_valid,
    input logic [      1:0][QueueIdxW-1:0] sched_queue_done_idx,
    input logic [Depth-1:0]                sched_queue_latest_clear,

    // Bank commands of the picks by their command fields, and which were placed
    input logic [NumPicks-1:0]            sched_queue_placed,
    input logic [NumPicks-1:0][BankW-1:0] sched_queue_pick_bank,
    input logic [NumPicks-1:0]            sched_queue_pick_act,
    input logic [NumPicks-1:0]            sched_queue_pick_close_bank,
    input logic [NumPicks-1:0]            sched_queue_pick_close_index,
    input logic [NumPicks-1:0]            sched_queue_pick_close_all,
    input logic [    RowW-1:0]            sched_queue_act_row,

    // Merge buffer given to an entry
    input logic                 sched_queue_mbuf_set,
    input logic [QueueIdxW-1:0] sched_queue_mbuf_idx,
    input logic [MergeBufW-1:0] sched_queue_mbuf_buf,

    // Age selection
    input  logic [NumReq-1:0][Depth-1:0] sched_queue_oldest_req,
    output logic [NumReq-1:0][Depth-1:0] queue_sched_oldest,

    // State
    output cmb_queue_entry_t [  Depth-1:0] queue_sched_entry,
    output logic             [  Depth-1:0] queue_sched_valid,
    output logic             [QueueIdxW:0] queue_sched_count
);

  localparam int unsigned AgeBits = Depth * (Depth - 1) / 2;
  localparam int unsigned IdxW = $clog2(Depth);

  cmb_queue_entry_t [    Depth-1:0]            entry_q;
  cmb_queue_entry_t [    Depth-1:0]            entry_d;
  logic             [    Depth-1:0]            entry_en;
  logic             [    Depth-1:0]            valid;
  logic             [    Depth-1:0]            ins_hit;
  logic             [QueueIdxW-1:0]            ins_idx;
  logic             [  QueueIdxW:0]            count_q;
  logic             [  QueueIdxW:0]            count_d;
  logic             [  QueueIdxW:0]            free_count;

  // Age matrix, upper triangle only: age_q bit for (i, j), i < j, is set when i is older
  logic             [  AgeBits-1:0]            age_q;
  logic             [  AgeBits-1:0]            age_d;
  logic             [    Depth-1:0][Depth-1:0] older;

  function automatic int unsigned age_pos(int unsigned i, int unsigned j);
    return i * Depth - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // Fields of the other queue kind and index bits past the depth are never
  // stored, so synthesis keeps no flop for them
  function automatic cmb_queue_entry_t kept(cmb_queue_entry_t entry);
    cmb_queue_entry_t result;
    result = entry;
    result.dep_idx = QueueIdxW'(entry.dep_idx[IdxW-1:0]);
    if (Write) begin
      result.merge = 1'b0;
    end else begin
      result.col        = '0;
      result.latest     = 1'b0;
      result.partial    = 1'b0;
      result.scrub      = 1'b0;
      result.port_odd   = 1'b0;
      result.mbuf_valid = 1'b0;
      result.mbuf       = '0;
    end
    return result;
  endfunction

  for (genvar e = 0; e < Depth; e++) begin : g_valid
    assign valid[e] = entry_q[e].valid;
  end

  // Insertion index
  always_comb begin
    ins_idx = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (!valid[e]) ins_idx = QueueIdxW'(e);
    end
  end

  always_comb begin
    ins_hit = '0;
    ins_hit[ins_idx[IdxW-1:0]] = sched_queue_ins_valid;
  end

  // Entry next state. The placed bits come from the end of the packer, so every
  // entry compares its bank and row against the picks first and the placed bits
  // only gate the row-hit and late updates just ahead of the flops.
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      logic [   BankW-1:0] bank;
      logic                dep_done;
      logic [NumPicks-1:0] act_at;
      logic [NumPicks-1:0] close_at;
      logic                row_match;
      logic                act_hit;
      logic                closed;
      entry_d[e] = entry_q[e];
      bank = {entry_q[e].bg, entry_q[e].ba};

      // Compares against the picks, placed or not
      for (int p = 0; p < NumPicks; p++) begin
        logic bank_match;
        logic index_match;
        bank_match = bank == sched_queue_pick_bank[p];
        index_match = bank[BaW-1:0] == sched_queue_pick_bank[p][BaW-1:0];
        act_at[p] = sched_queue_pick_act[p] && bank_match;
        close_at[p] = sched_queue_pick_close_all[p] ||
                      (sched_queue_pick_close_index[p] && index_match) ||
                      (sched_queue_pick_close_bank[p] && bank_match);
      end
      row_match = entry_q[e].row == sched_queue_act_row;

      // Placement gates last
      act_hit = (act_at & sched_queue_placed) != '0;
      closed = (close_at & sched_queue_placed) != '0;

      // The dependency names one write, so two index compares replace a lookup
      dep_done = 1'b0;
      for (int d = 0; d < 2; d++) begin
        dep_done |= sched_queue_done_valid[d] &&
                    entry_q[e].dep_idx[IdxW-1:0] == sched_queue_done_idx[d][IdxW-1:0];
      end

      if (sched_queue_free[e]) entry_d[e].valid = 1'b0;
      if (entry_q[e].dep_valid && dep_done) begin
        entry_d[e].dep_valid = 1'b0;
      end
      if (sched_queue_latest_clear[e]) entry_d[e].latest = 1'b0;

      if (closed) entry_d[e].row_hit = 1'b0;
      if (act_hit) entry_d[e].row_hit = row_match;

      if (sched_queue_mbuf_set && sched_queue_mbuf_idx == QueueIdxW'(e)) begin
        entry_d[e].mbuf_valid = 1'b1;
        entry_d[e].mbuf       = sched_queue_mbuf_buf;
      end

      if (ins_hit[e]) begin
        entry_d[e]       = sched_queue_ins_entry;
        entry_d[e].valid = 1'b1;
      end

      // A new row ends the wait of every late entry of the bank
      if (!ins_hit[e] && act_hit) entry_d[e].late = 1'b0;

      entry_d[e]  = kept(entry_d[e]);
      entry_en[e] = valid[e] || ins_hit[e];
    end
  end

  for (genvar e = 0; e < Depth; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) entry_q[e] <= '0;
      else if (entry_en[e]) entry_q[e] <= entry_d[e];
    end
  end

  // Age update: the new entry is younger than every other
  always_comb begin
    age_d = age_q;
    for (int i = 0; i < Depth; i++) begin
      for (int j = i + 1; j < Depth; j++) begin
        if (ins_hit[j]) age_d[age_pos(i, j)] = 1'b1;
        if (ins_hit[i]) age_d[age_pos(i, j)] = 1'b0;
      end
    end
  end

  // Reset value is the index order, which is already a strict order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= '1;
    else if (sched_queue_ins_valid) age_q <= age_d;
  end

  always_comb begin
    older = '0;
    for (int i = 0; i < Depth; i++) begin
      for (int j = i + 1; j < Depth; j++) begin
        older[i][j] = age_q[age_pos(i, j)];
        older[j][i] = !age_q[age_pos(i, j)];
      end
    end
  end

  // Oldest of each request vector
  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      for (int e = 0; e < Depth; e++) begin
        logic beaten;
        beaten = 1'b0;
        for (int o = 0; o < Depth; o++) begin
          beaten |= sched_queue_oldest_req[r][o] && older[o][e];
        end
        queue_sched_oldest[r][e] = sched_queue_oldest_req[r][e] && !beaten;
      end
    end
  end

  // Occupancy
  always_comb begin
    free_count = '0;
    for (int e = 0; e < Depth; e++) begin
      free_count += (QueueIdxW + 1)'(sched_queue_free[e] && valid[e]);
    end
    count_d = count_q + (QueueIdxW + 1)'(sched_queue_ins_valid) - free_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_d;
  end

  assign queue_sched_ins_idx = ins_idx;
  assign queue_sched_entry   = entry_q;
  assign queue_sched_valid   = valid;
  assign queue_sched_count   = count_q;

endmodule
