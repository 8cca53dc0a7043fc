// Read side of an AXI port. Each AR burst is split into line runs, and every
// line takes one of the 32 return slots before its request enters the FIFO of
// its subchannel. Slots of one ID form a chain through a stored head flag, a
// youngest flag and a next index, and a line leaves its slot for the two-line
// output buffer only as head of its chain, so R keeps AR order per ID whatever
// order the subchannels return in. The slot flops hold only what is searched
// in parallel, and the beat fields sit in a register file read when the line
// leaves.
module cmb_axi_port_rd
  import cmb_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    // Only the capacity is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [LineAddrW-1:0] sc_mask,
    input logic                     traffic_ready,

    // AXI read address
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    input  logic [  AxiIdW-1:0] s_axi_arid,
    input  logic [AxiAddrW-1:0] s_axi_araddr,
    input  logic [ AxiLenW-1:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic [ AxiQosW-1:0] s_axi_arqos,

    // AXI read data
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,
    output logic [  AxiIdW-1:0] s_axi_rid,
    output logic [AxiDataW-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,

    // Read line requests
    output cmb_port_req_t [NumSc-1:0] port_arb_rd_req,
    output logic          [NumSc-1:0] port_arb_rd_valid,
    input  logic          [NumSc-1:0] arb_port_rd_ready,

    // Returned lines
    input cmb_ret_t [NumSc-1:0] dp_port_ret,

    output logic rd_idle
);

  localparam int unsigned UserW = AxiIdW + AxiQosW;
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned OutLines = 2;
  localparam int unsigned HalfW = LineW / 2;

  // Beats of one line, advanced beat by beat on R
  typedef struct packed {
    logic [LineOffsetW-1:0] off;
    logic [2:0]             size;
    logic [LineOffsetW-1:0] wmask;
    logic [6:0]             count;
    logic                   last;
  } beats_t;

  // Per-slot fields read only when the line leaves
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    beats_t            beats;
  } slot_meta_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    cmb_resp_e         resp;
    beats_t            beats;
  } out_meta_t;

  // Fields of a request that differ between lines
  typedef struct packed {
    logic [ReturnSlotW-1:0] rslot;
    logic [AxiQosW-1:0]     qos;
    logic [LineAddrW-1:0]   line;
  } fifo_entry_t;

  function automatic logic [LineOffsetW-1:0] next_offset(
      logic [LineOffsetW-1:0] off, logic [2:0] size, logic [LineOffsetW-1:0] wmask);
    logic [LineOffsetW-1:0] aligned;
    aligned = off & ~((LineOffsetW'(1) << size) - 1'b1);
    return (off & ~wmask) | ((aligned + (LineOffsetW'(1) << size)) & wmask);
  endfunction

  // Splitter
  logic                                           split_burst_ready;
  logic                                           split_run_valid;
  logic        [  LineAddrW-1:0]                  split_run_line;
  logic        [LineOffsetW-1:0]                  split_run_off;
  logic        [            2:0]                  split_run_size;
  logic        [LineOffsetW-1:0]                  split_run_wmask;
  logic        [            6:0]                  split_run_count;
  logic                                           split_run_last;
  logic        [      UserW-1:0]                  split_run_user;
  logic                                           split_idle;
  logic        [     AxiIdW-1:0]                  split_run_id;
  logic        [    AxiQosW-1:0]                  split_run_qos;
  logic                                           run_sc;
  logic                                           run_out_of_range;

  // Request FIFOs
  logic        [      NumSc-1:0]                  fifo_push;
  logic        [      NumSc-1:0]                  fifo_full;
  logic        [      NumSc-1:0]                  fifo_empty;
  fifo_entry_t                                    fifo_push_entry;
  fifo_entry_t [      NumSc-1:0]                  fifo_head;

  // Slot array
  logic        [ReturnSlots-1:0]                  slot_busy_q;
  logic        [ReturnSlots-1:0]                  slot_ready_q;
  logic        [ReturnSlots-1:0]                  slot_head_q;
  logic        [ReturnSlots-1:0]                  slot_youngest_q;
  logic        [ReturnSlots-1:0]                  slot_sc_q;
  logic        [ReturnSlots-1:0]                  slot_decerr_q;
  logic        [ReturnSlots-1:0][     AxiIdW-1:0] slot_id_q;
  logic        [ReturnSlots-1:0][ReturnSlotW-1:0] slot_next_q;
  cmb_resp_e   [ReturnSlots-1:0]                  slot_resp_q;

  logic                                           alloc_fire;
  logic        [ReturnSlotW-1:0]                  alloc_idx;
  slot_meta_t                                     alloc_meta;
  logic        [ReturnSlots-1:0]                  alloc_match;
  logic                                           alloc_linked;

  logic        [ReturnSlots-1:0]                  leave_onehot;
  logic                                           leave_valid;
  logic        [ReturnSlotW-1:0]                  leave_idx;
  logic        [ReturnSlots-1:0]                  handoff_onehot;
  slot_meta_t                                     leave_meta;

  // Choice of the line that leaves
  logic        [ReturnSlots-1:0]                  pick_candidate;
  logic        [ReturnSlotW-1:0]                  pick_last_q;
  logic        [ReturnSlots-1:0]                  pick_mask;
  logic                                           pick_valid;
  logic        [ReturnSlotW-1:0]                  pick_idx;
  logic        [ReturnSlotW-1:0]                  pick_idx_masked;
  logic        [ReturnSlotW-1:0]                  pick_idx_any;
  logic                                           pick_fire;
  logic        [      NumSc-1:0]                  bypass_candidate;
  logic                                           bypass_fire;
  logic                                           bypass_sc;
  logic        [ReturnSlotW-1:0]                  bypass_idx;

  // Line in its second cycle: meta from the register file, data from a bank
  logic                                           load_q;
  logic                                           load_pick_q;
  logic                                           load_bank_q;
  logic                                           load_sc_q;
  logic                                           load_entry_q;
  cmb_resp_e                                      load_resp_q;
  out_meta_t                                      load_meta;

  logic        [      NumSc-1:0]                  bank_en;
  logic        [      NumSc-1:0][      LineW-1:0] bank_rdata;

  // Output buffer
  logic        [   OutLines-1:0]                  out_valid_q;
  out_meta_t   [   OutLines-1:0]                  out_meta_q;
  out_meta_t   [   OutLines-1:0]                  out_meta_now;
  logic        [   OutLines-1:0][      LineW-1:0] out_data_q;
  logic        [            1:0]                  out_used_q;
  logic                                           out_read_ptr_q;
  logic                                           out_write_ptr_q;
  logic                                           out_room;
  logic        [      LineW-1:0]                  ret_data;
  logic        [      LineW-1:0]                  bank_data;
  logic        [   OutLines-1:0]                  out_from_ret;
  logic        [   OutLines-1:0]                  out_from_bank;
  logic        [   OutLines-1:0]                  out_keep;
  logic        [   OutLines-1:0][            1:0] out_half_sel;
  out_meta_t                                      out_head;
  logic                                           out_beat;
  logic                                           out_pop;

  // AR split
  assign s_axi_arready = traffic_ready && split_burst_ready;

  cmb_burst_split #(
      .UserW(UserW)
  ) u_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .burst_valid(s_axi_arvalid && s_axi_arready),
      .burst_ready(split_burst_ready),
      .burst_addr (s_axi_araddr),
      .burst_len  (s_axi_arlen),
      .burst_size (s_axi_arsize),
      .burst_kind (s_axi_arburst),
      .burst_user ({s_axi_arid, s_axi_arqos}),
      .run_valid  (split_run_valid),
      .run_line   (split_run_line),
      .run_off    (split_run_off),
      .run_size   (split_run_size),
      .run_wmask  (split_run_wmask),
      .run_count  (split_run_count),
      .run_last   (split_run_last),
      .run_user   (split_run_user),
      .run_advance(alloc_fire),
      .split_idle (split_idle)
  );

  assign {split_run_id, split_run_qos} = split_run_user;

  // Subchannel and range of the line
  assign run_sc = ^(split_run_line & sc_mask);
  assign run_out_of_range = {1'b0, split_run_line} >= cfg.capacity;

  // Slot reservation
  cmb_first_set #(
      .Width(ReturnSlots)
  ) u_alloc_first (
      .vector(~slot_busy_q),
      .index (alloc_idx)
  );

  // Lines of accepted bursts keep going while traffic is off
  assign alloc_fire = split_run_valid && !(&slot_busy_q) &&
      (run_out_of_range || !fifo_full[run_sc]);

  assign alloc_meta.id = split_run_id;
  assign alloc_meta.beats.off = split_run_off;
  assign alloc_meta.beats.size = split_run_size;
  assign alloc_meta.beats.wmask = split_run_wmask;
  assign alloc_meta.beats.count = split_run_count;
  assign alloc_meta.beats.last = split_run_last;

  // A slot leaving this cycle is left out of the match, so a new line of its
  // ID becomes head at once and nothing links to a slot about to be freed.
  always_comb begin
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      alloc_match[t] = slot_busy_q[t] && slot_youngest_q[t] && !leave_onehot[t] &&
          (slot_id_q[t] == split_run_id);
    end
  end

  assign alloc_linked = |alloc_match;

  // Line requests
  assign fifo_push_entry.rslot = alloc_idx;
  assign fifo_push_entry.qos = split_run_qos;
  assign fifo_push_entry.line = split_run_line;

  for (genvar s = 0; s < NumSc; s++) begin : g_fifo
    assign fifo_push[s] = alloc_fire && !run_out_of_range && (run_sc == 1'(s));

    cmb_line_fifo #(
        .Width($bits(fifo_entry_t)),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fifo_push[s]),
        .push_data(fifo_push_entry),
        .full     (fifo_full[s]),
        .pop_valid(port_arb_rd_valid[s]),
        .pop_data (fifo_head[s]),
        .pop_ready(arb_port_rd_ready[s]),
        .empty    (fifo_empty[s])
    );

    always_comb begin
      port_arb_rd_req[s] = '0;
      port_arb_rd_req[s].port = PortIndex[PortW-1:0];
      port_arb_rd_req[s].rslot = fifo_head[s].rslot;
      port_arb_rd_req[s].qos = fifo_head[s].qos;
      port_arb_rd_req[s].line = fifo_head[s].line;
    end
  end

  // Output buffer load. Stored lines that head their chain are picked round
  // robin and read from their bank unless the subchannel writes it this cycle.
  // A returning head line goes straight in when nothing was picked.
  always_comb begin
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      pick_candidate[t] = slot_busy_q[t] && slot_ready_q[t] && slot_head_q[t] &&
          (slot_decerr_q[t] || !dp_port_ret[slot_sc_q[t]].valid);
    end
  end

  cmb_first_set #(
      .Width(ReturnSlots)
  ) u_pick_masked (
      .vector(pick_candidate & pick_mask),
      .index (pick_idx_masked)
  );

  cmb_first_set #(
      .Width(ReturnSlots)
  ) u_pick_any (
      .vector(pick_candidate),
      .index (pick_idx_any)
  );

  assign pick_mask  = ~((ReturnSlots'(2) << pick_last_q) - 1'b1);
  assign pick_valid = |pick_candidate;
  assign pick_idx   = (|(pick_candidate & pick_mask)) ? pick_idx_masked : pick_idx_any;

  assign out_room   = (out_used_q != 2'(OutLines)) || out_pop;
  assign pick_fire  = pick_valid && out_room;

  for (genvar s = 0; s < NumSc; s++) begin : g_bypass
    assign bypass_candidate[s] = dp_port_ret[s].valid && slot_head_q[dp_port_ret[s].rslot];
  end

  // A picked line arriving this cycle owns the buffer's write port
  assign bypass_fire = !pick_valid && !(load_q && load_pick_q) && (|bypass_candidate) && out_room;
  assign bypass_sc   = !bypass_candidate[0];
  assign bypass_idx  = dp_port_ret[bypass_sc].rslot;

  always_comb begin
    leave_onehot = '0;
    leave_valid = pick_fire || bypass_fire;
    leave_idx = pick_fire ? pick_idx : bypass_idx;
    if (leave_valid) begin
      leave_onehot[leave_idx] = 1'b1;
    end
    handoff_onehot = '0;
    if (leave_valid && !slot_youngest_q[leave_idx]) begin
      handoff_onehot[slot_next_q[leave_idx]] = 1'b1;
    end
  end

  // Slot control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q     <= '0;
      slot_ready_q    <= '0;
      slot_head_q     <= '0;
      slot_youngest_q <= '0;
      slot_sc_q       <= '0;
      slot_decerr_q   <= '0;
    end else begin
      for (int unsigned t = 0; t < ReturnSlots; t++) begin
        if (leave_onehot[t]) begin
          slot_busy_q[t] <= 1'b0;
        end
        if (handoff_onehot[t]) begin
          slot_head_q[t] <= 1'b1;
        end
        if (alloc_match[t] && alloc_fire) begin
          slot_youngest_q[t] <= 1'b0;
        end
      end

      for (int unsigned s = 0; s < NumSc; s++) begin
        if (dp_port_ret[s].valid) begin
          slot_ready_q[dp_port_ret[s].rslot] <= 1'b1;
        end
      end

      if (alloc_fire) begin
        slot_busy_q[alloc_idx] <= 1'b1;
        slot_ready_q[alloc_idx] <= run_out_of_range;
        slot_head_q[alloc_idx] <= !alloc_linked;
        slot_youngest_q[alloc_idx] <= 1'b1;
        slot_sc_q[alloc_idx] <= run_sc;
        slot_decerr_q[alloc_idx] <= run_out_of_range;
      end
    end
  end

  // Slot payload, qualified by the busy flag
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      if (alloc_match[t] && alloc_fire) begin
        slot_next_q[t] <= alloc_idx;
      end
    end

    for (int unsigned s = 0; s < NumSc; s++) begin
      if (dp_port_ret[s].valid) begin
        slot_resp_q[dp_port_ret[s].rslot] <= dp_port_ret[s].resp;
      end
    end

    if (alloc_fire) begin
      slot_id_q[alloc_idx]   <= split_run_id;
      slot_resp_q[alloc_idx] <= run_out_of_range ? RESP_DECERR : RESP_OKAY;
    end
  end

  cmb_ram_rf #(
      .Width($bits(slot_meta_t)),
      .Depth(ReturnSlots)
  ) u_meta (
      .clk    (clk),
      .wr_en  (alloc_fire),
      .wr_addr(alloc_idx),
      .wr_data(alloc_meta),
      .rd_en  (leave_valid),
      .rd_addr(leave_idx),
      .rd_data(leave_meta)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_last_q <= ReturnSlotW'(ReturnSlots - 1);
    end else if (pick_fire) begin
      pick_last_q <= pick_idx;
    end
  end

  // Return banks, written by the subchannels with priority
  for (genvar s = 0; s < NumSc; s++) begin : g_bank
    assign bank_en[s] = dp_port_ret[s].valid ||
        (pick_fire && (slot_sc_q[pick_idx] == 1'(s)) && !slot_decerr_q[pick_idx]);

    cmb_ram_sp #(
        .Width(LineW),
        .Depth(ReturnSlots)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[s]),
        .we   (dp_port_ret[s].valid),
        .addr (dp_port_ret[s].valid ? dp_port_ret[s].rslot : pick_idx),
        .wdata(dp_port_ret[s].data),
        .rdata(bank_rdata[s])
    );
  end

  // The line that left last cycle: its meta arrives from the register file,
  // and a picked line's data from its bank. An out-of-range line reads no
  // bank and is loaded as zeros.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q       <= 1'b0;
      load_pick_q  <= 1'b0;
      load_bank_q  <= 1'b0;
      load_sc_q    <= 1'b0;
      load_entry_q <= 1'b0;
      load_resp_q  <= RESP_OKAY;
    end else begin
      load_q <= leave_valid;
      if (leave_valid) begin
        load_pick_q  <= pick_fire;
        load_bank_q  <= pick_fire && !slot_decerr_q[pick_idx];
        load_sc_q    <= pick_fire ? slot_sc_q[pick_idx] : bypass_sc;
        load_entry_q <= out_write_ptr_q;
        load_resp_q  <= pick_fire ? slot_resp_q[pick_idx] : dp_port_ret[bypass_sc].resp;
      end
    end
  end

  assign load_meta.id = leave_meta.id;
  assign load_meta.resp = load_resp_q;
  assign load_meta.beats = leave_meta.beats;

  // Meta of each buffered line as seen this cycle
  always_comb begin
    for (int unsigned e = 0; e < OutLines; e++) begin
      out_meta_now[e] = (load_q && (load_entry_q == 1'(e))) ? load_meta : out_meta_q[e];
    end
  end

  // R beats
  assign out_head = out_meta_now[out_read_ptr_q];
  assign out_beat = s_axi_rvalid && s_axi_rready;
  assign out_pop = out_beat && (out_head.beats.count == 7'd1);

  assign s_axi_rvalid = out_valid_q[out_read_ptr_q];
  assign s_axi_rid = out_head.id;
  assign s_axi_rresp = out_head.resp;
  assign s_axi_rlast = out_head.beats.last && (out_head.beats.count == 7'd1);

  // Line data. The sources are paired first so that every buffer bit takes
  // three AND-OR terms (returned line, bank line, hold), which map to one
  // gate per bit. A line loaded with no source selected is all zeros.
  assign ret_data = ({LineW{!bypass_sc}} & dp_port_ret[0].data) |
      ({LineW{bypass_sc}} & dp_port_ret[1].data);
  assign bank_data = ({LineW{!load_sc_q}} & bank_rdata[0]) | ({LineW{load_sc_q}} & bank_rdata[1]);

  always_comb begin
    for (int unsigned e = 0; e < OutLines; e++) begin
      out_from_ret[e] = bypass_fire && (out_write_ptr_q == 1'(e));
      out_from_bank[e] = load_q && load_bank_q && (load_entry_q == 1'(e));
      out_keep[e] = !out_from_ret[e] && !(load_q && load_pick_q && (load_entry_q == 1'(e)));
      out_half_sel[e][0] = (out_read_ptr_q == 1'(e)) && !out_head.beats.off[LineOffsetW-1];
      out_half_sel[e][1] = (out_read_ptr_q == 1'(e)) && out_head.beats.off[LineOffsetW-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < OutLines; e++) begin
      out_data_q[e] <= ({LineW{out_from_ret[e]}} & ret_data) |
          ({LineW{out_from_bank[e]}} & bank_data) | ({LineW{out_keep[e]}} & out_data_q[e]);
    end
  end

  always_comb begin
    s_axi_rdata = '0;
    for (int unsigned e = 0; e < OutLines; e++) begin
      s_axi_rdata = s_axi_rdata | ({HalfW{out_half_sel[e][0]}} & out_data_q[e][HalfW-1:0]) |
          ({HalfW{out_half_sel[e][1]}} & out_data_q[e][LineW-1:HalfW]);
    end
  end

  // Buffer control. A line takes its entry when it leaves its slot. A
  // returning line is valid on R the next cycle, a picked line once its bank
  // read has arrived.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q     <= '0;
      out_used_q      <= '0;
      out_read_ptr_q  <= 1'b0;
      out_write_ptr_q <= 1'b0;
    end else begin
      if (out_pop) begin
        out_valid_q[out_read_ptr_q] <= 1'b0;
        out_read_ptr_q <= !out_read_ptr_q;
      end
      if (bypass_fire) begin
        out_valid_q[out_write_ptr_q] <= 1'b1;
      end
      if (load_q && load_pick_q) begin
        out_valid_q[load_entry_q] <= 1'b1;
      end
      if (leave_valid) begin
        out_write_ptr_q <= !out_write_ptr_q;
      end
      if (leave_valid != out_pop) begin
        out_used_q <= leave_valid ? out_used_q + 1'b1 : out_used_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < OutLines; e++) begin
      if (out_beat && !out_pop && (out_read_ptr_q == 1'(e))) begin
        out_meta_q[e] <= out_meta_now[e];
        out_meta_q[e].beats.count <= out_meta_now[e].beats.count - 1'b1;
        out_meta_q[e].beats.off <= next_offset(
            out_meta_now[e].beats.off, out_meta_now[e].beats.size, out_meta_now[e].beats.wmask
        );
      end else if (load_q && (load_entry_q == 1'(e))) begin
        out_meta_q[e] <= load_meta;
      end
    end
  end

  assign rd_idle = split_idle && (&fifo_empty) && !(|slot_busy_q) && !load_q && !(|out_valid_q);

endmodule
