// Read side of an AXI port. Each AR burst is split into line runs, and every
// line takes one of the 32 return slots before its request enters the FIFO of
// its subchannel. Slots of one ID key form a chain through a stored head flag,
// a youngest flag and a next index, and only the head of a chain may go to R,
// so R keeps AR order per ID whatever order the subchannels return in. Returned
// lines stay in their slot's entry of the return bank, a register file with
// its own read port, and R reads the line there on every cycle it shows one of
// its beats, so no line is copied into an output buffer.
module cmb_axi_port_rd
  import cmb_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumSc     = 2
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
  localparam int unsigned HalfW = LineW / 2;
  localparam int unsigned SliceW = 64;
  localparam int unsigned KeyW = 4;
  localparam int unsigned Slices = LineW / SliceW;

  // Beats of one line, advanced beat by beat on R
  typedef struct packed {
    logic [LineOffsetW-1:0] off;
    logic [2:0]             size;
    logic [LineOffsetW-1:0] wmask;
    logic [6:0]             count;
    logic                   last;
  } beats_t;

  // Per-slot fields read when the line goes to R
  typedef struct packed {
    logic              sc;
    logic              decerr;
    logic [AxiIdW-1:0] id;
    beats_t            beats;
  } slot_meta_t;

  // Chains are kept per ID key, the two halves of the ID folded together.
  // Reads of two IDs with one key return in AR order, which AXI allows.
  function automatic logic [KeyW-1:0] id_key(logic [AxiIdW-1:0] id);
    return id[KeyW-1:0] ^ id[AxiIdW-1:KeyW];
  endfunction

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
  logic                                     split_burst_ready;
  logic                                     split_run_valid;
  logic        [  LineAddrW-1:0]            split_run_line;
  logic        [LineOffsetW-1:0]            split_run_off;
  logic        [            2:0]            split_run_size;
  logic        [LineOffsetW-1:0]            split_run_wmask;
  logic        [            6:0]            split_run_count;
  logic                                     split_run_last;
  logic        [      UserW-1:0]            split_run_user;
  logic                                     split_idle;
  logic        [     AxiIdW-1:0]            split_run_id;
  logic        [    AxiQosW-1:0]            split_run_qos;
  logic                                     run_sc;
  logic                                     run_out_of_range;

  // Request FIFOs
  logic        [      NumSc-1:0]            fifo_push;
  logic        [      NumSc-1:0]            fifo_full;
  logic        [      NumSc-1:0]            fifo_empty;
  fifo_entry_t                              fifo_push_entry;
  fifo_entry_t [      NumSc-1:0]            fifo_head;

  // Slot array
  logic        [ReturnSlots-1:0]            slot_busy_q;
  logic        [ReturnSlots-1:0]            slot_ready_q;
  logic        [ReturnSlots-1:0]            slot_head_q;
  logic        [ReturnSlots-1:0]            slot_youngest_q;
  logic        [ReturnSlots-1:0][ KeyW-1:0] slot_key_q;
  logic        [ReturnSlots-1:0]            slot_error_q;

  logic                                     alloc_fire;
  logic        [ReturnSlotW-1:0]            alloc_idx;
  slot_meta_t                               alloc_meta;
  logic        [ReturnSlots-1:0]            alloc_match;
  logic                                     alloc_linked;
  logic        [ReturnSlotW-1:0]            alloc_prev;

  logic        [ReturnSlots-1:0]            leave_onehot;
  logic                                     leave_valid;
  logic        [ReturnSlotW-1:0]            leave_idx;
  logic                                     handoff_valid_q;
  logic        [ReturnSlotW-1:0]            handoff_idx;
  logic        [ReturnSlots-1:0]            handoff_onehot;
  slot_meta_t                               leave_meta;

  // Choice of the next line for R
  logic        [ReturnSlots-1:0]            pick_candidate;
  logic        [ReturnSlotW-1:0]            pick_last_q;
  logic        [ReturnSlots-1:0]            pick_mask;
  logic                                     pick_valid;
  logic        [ReturnSlotW-1:0]            pick_idx;
  logic        [ReturnSlotW-1:0]            pick_idx_masked;
  logic        [ReturnSlotW-1:0]            pick_idx_any;
  logic                                     pick_fire;

  // Return banks
  logic        [      NumSc-1:0]            bank_rd_en;
  logic        [ReturnSlotW-1:0]            bank_rd_addr;
  logic        [      NumSc-1:0][LineW-1:0] bank_rdata;

  // Line on R. Its beat fields come from the register file in its first
  // cycle and from the out_meta_q register after that.
  logic                                     out_valid_q;
  logic                                     out_first_q;
  logic        [ReturnSlotW-1:0]            out_slot_q;
  logic                                     out_error_q;
  slot_meta_t                               out_meta_q;
  slot_meta_t                               out_head;
  logic                                     out_room;
  logic                                     out_beat;
  logic                                     out_pop;
  logic        [      NumSc-1:0][      1:0] out_half_sel;

  // AR split
  assign s_axi_arready = traffic_ready && split_burst_ready;

  // The AR splitter has no burst queue. Its ready depends only on slot and
  // FIFO state, never on ARVALID.
  cmb_burst_split #(
      .UserW(UserW),
      .Queue(1'b0)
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

  assign alloc_meta.sc = run_sc;
  assign alloc_meta.decerr = run_out_of_range;
  assign alloc_meta.id = split_run_id;
  assign alloc_meta.beats.off = split_run_off;
  assign alloc_meta.beats.size = split_run_size;
  assign alloc_meta.beats.wmask = split_run_wmask;
  assign alloc_meta.beats.count = split_run_count;
  assign alloc_meta.beats.last = split_run_last;

  // A slot picked for R this cycle is left out of the match, so a new line of
  // its key becomes head at once and nothing links behind a slot that has
  // already handed its chain on.
  always_comb begin
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      alloc_match[t] = slot_busy_q[t] && slot_youngest_q[t] && !leave_onehot[t] &&
          (slot_key_q[t] == id_key(split_run_id));
    end
  end

  assign alloc_linked = |alloc_match;

  // Index of the matched slot
  always_comb begin
    alloc_prev = '0;
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      alloc_prev = alloc_prev | ({ReturnSlotW{alloc_match[t]}} & ReturnSlotW'(t));
    end
  end

  // Line requests
  assign fifo_push_entry.rslot = alloc_idx;
  assign fifo_push_entry.qos   = split_run_qos;
  assign fifo_push_entry.line  = split_run_line;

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

  // Pick of the next line. Lines whose data is in and that head their chain
  // are taken round robin, as R finishes the line before.
  always_comb begin
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      pick_candidate[t] = slot_busy_q[t] && slot_ready_q[t] && slot_head_q[t];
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

  assign out_room   = !out_valid_q || out_pop;
  assign pick_fire  = pick_valid && out_room;

  // A picked line is no longer the youngest of its chain, so a new line of
  // its key starts a chain of its own and follows it on R. Its successor, if
  // any, is read from the next-index register file and becomes head in the
  // following cycle, which is before the picked line's last beat can go
  // unless the line has a single beat. The slot stays busy until that beat.
  always_comb begin
    leave_onehot = '0;
    leave_valid = pick_fire;
    leave_idx = pick_idx;
    if (pick_fire) begin
      leave_onehot[pick_idx] = 1'b1;
    end
    handoff_onehot = '0;
    if (handoff_valid_q) begin
      handoff_onehot[handoff_idx] = 1'b1;
    end
  end

  cmb_ram_rf #(
      .Width(ReturnSlotW),
      .Depth(ReturnSlots)
  ) u_next (
      .clk    (clk),
      .wr_en  (alloc_fire && alloc_linked),
      .wr_addr(alloc_prev),
      .wr_data(alloc_idx),
      .rd_en  (pick_fire),
      .rd_addr(pick_idx),
      .rd_data(handoff_idx)
  );

  // Slot control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q     <= '0;
      slot_ready_q    <= '0;
      slot_head_q     <= '0;
      slot_youngest_q <= '0;
      handoff_valid_q <= 1'b0;
    end else begin
      handoff_valid_q <= pick_fire && !slot_youngest_q[pick_idx];

      for (int unsigned t = 0; t < ReturnSlots; t++) begin
        if (leave_onehot[t]) begin
          slot_head_q[t] <= 1'b0;
          slot_youngest_q[t] <= 1'b0;
        end
        if (handoff_onehot[t]) begin
          slot_head_q[t] <= 1'b1;
        end
        if (alloc_match[t] && alloc_fire) begin
          slot_youngest_q[t] <= 1'b0;
        end
      end

      if (out_pop) begin
        slot_busy_q[out_slot_q] <= 1'b0;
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
      end
    end
  end

  // Slot payload, qualified by the busy flag. A returned line keeps only
  // whether it failed its check, because the data path answers OKAY or
  // SLVERR. An out-of-range line is never returned and answers DECERR.
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NumSc; s++) begin
      if (dp_port_ret[s].valid) begin
        slot_error_q[dp_port_ret[s].rslot] <= dp_port_ret[s].resp != RESP_OKAY;
      end
    end

    if (alloc_fire) begin
      slot_key_q[alloc_idx] <= id_key(split_run_id);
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

  // Return banks, one per subchannel, in 64-bit register file slices. A
  // picked line is read from both banks, because its subchannel comes out of
  // the slot register file with it. The line on R is read again on every
  // cycle it is shown, since read data is only good for the cycle after a
  // read. An entry is read only once its slot is marked ready, so the two
  // ports of a slice never meet on one entry.
  assign bank_rd_addr = pick_fire ? pick_idx : out_slot_q;

  for (genvar s = 0; s < NumSc; s++) begin : g_bank
    assign bank_rd_en[s] = pick_fire || (out_valid_q && !out_pop && (out_head.sc == 1'(s)));

    for (genvar k = 0; k < Slices; k++) begin : g_slice
      cmb_ram_rf #(
          .Width(SliceW),
          .Depth(ReturnSlots)
      ) u_bank (
          .clk    (clk),
          .wr_en  (dp_port_ret[s].valid),
          .wr_addr(dp_port_ret[s].rslot),
          .wr_data(dp_port_ret[s].data[k*SliceW+:SliceW]),
          .rd_en  (bank_rd_en[s]),
          .rd_addr(bank_rd_addr),
          .rd_data(bank_rdata[s][k*SliceW+:SliceW])
      );
    end
  end

  // Line on R
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
    end else begin
      out_first_q <= pick_fire;
      if (out_pop) begin
        out_valid_q <= 1'b0;
      end
      if (pick_fire) begin
        out_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_fire) begin
      out_slot_q  <= pick_idx;
      out_error_q <= slot_error_q[pick_idx];
    end
  end

  assign out_head = out_first_q ? leave_meta : out_meta_q;

  always_ff @(posedge clk) begin
    if (out_beat) begin
      out_meta_q <= out_head;
      out_meta_q.beats.count <= out_head.beats.count - 1'b1;
      out_meta_q.beats.off <= next_offset(
          out_head.beats.off, out_head.beats.size, out_head.beats.wmask
      );
    end else if (out_first_q) begin
      out_meta_q <= out_head;
    end
  end

  // R beats
  assign out_beat = s_axi_rvalid && s_axi_rready;
  assign out_pop = out_beat && (out_head.beats.count == 7'd1);

  assign s_axi_rvalid = out_valid_q;
  assign s_axi_rid = out_head.id;
  assign s_axi_rresp = out_head.decerr ? RESP_DECERR : out_error_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axi_rlast = out_head.beats.last && (out_head.beats.count == 7'd1);

  // Beat data. An out-of-range line selects no half and reads as zeros.
  always_comb begin
    for (int unsigned s = 0; s < NumSc; s++) begin
      out_half_sel[s][0] = !out_head.decerr && (out_head.sc == 1'(s)) &&
          !out_head.beats.off[LineOffsetW-1];
      out_half_sel[s][1] = !out_head.decerr && (out_head.sc == 1'(s)) &&
          out_head.beats.off[LineOffsetW-1];
    end
  end

  always_comb begin
    s_axi_rdata = '0;
    for (int unsigned s = 0; s < NumSc; s++) begin
      s_axi_rdata = s_axi_rdata | ({HalfW{out_half_sel[s][0]}} & bank_rdata[s][HalfW-1:0]) |
          ({HalfW{out_half_sel[s][1]}} & bank_rdata[s][LineW-1:HalfW]);
    end
  end

  assign rd_idle = split_idle && (&fifo_empty) && !(|slot_busy_q);

endmodule
