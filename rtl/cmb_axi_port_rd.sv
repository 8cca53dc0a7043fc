// Read side of an AXI port. Each AR burst is split into line runs, mapped, and
// given one of the 32 return slots before its line request enters the FIFO of
// its subchannel. Slots of one ID form a chain through a stored head flag, a
// youngest flag and a next index, and a line leaves its slot for the two-line
// output buffer only as head of its chain, so R keeps AR order per ID whatever
// order the subchannels return in. Returned lines land in one single-port bank
// per subchannel, or go straight into the output buffer when they head their
// chain and the buffer has room.
module cmb_axi_port_rd
  import cmb_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,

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

  // Beats of one line, advanced beat by beat on R
  typedef struct packed {
    logic [LineOffsetW-1:0] off;
    logic [2:0]             size;
    logic [LineOffsetW-1:0] wmask;
    logic [6:0]             count;
    logic                   last;
  } beats_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    cmb_resp_e         resp;
    beats_t            beats;
  } out_meta_t;

  function automatic logic [LineOffsetW-1:0] next_offset(
      logic [LineOffsetW-1:0] off, logic [2:0] size, logic [LineOffsetW-1:0] wmask);
    logic [LineOffsetW-1:0] aligned;
    aligned = off & ~((LineOffsetW'(1) << size) - 1'b1);
    return (off & ~wmask) | ((aligned + (LineOffsetW'(1) << size)) & wmask);
  endfunction

  function automatic logic [ReturnSlotW-1:0] first_set(logic [ReturnSlots-1:0] vector);
    logic [ReturnSlotW-1:0] index;
    index = '0;
    for (int i = ReturnSlots - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = ReturnSlotW'(i);
      end
    end
    return index;
  endfunction

  // Splitter
  logic                                             split_burst_ready;
  logic                                             split_run_valid;
  logic          [  LineAddrW-1:0]                  split_run_line;
  logic          [LineOffsetW-1:0]                  split_run_off;
  logic          [            2:0]                  split_run_size;
  logic          [LineOffsetW-1:0]                  split_run_wmask;
  logic          [            6:0]                  split_run_count;
  logic                                             split_run_last;
  logic          [      UserW-1:0]                  split_run_user;
  logic                                             split_idle;
  logic          [     AxiIdW-1:0]                  split_run_id;
  logic          [    AxiQosW-1:0]                  split_run_qos;
  cmb_map_addr_t                                    map_split_addr;

  // Request FIFOs
  logic          [      NumSc-1:0]                  fifo_push;
  logic          [      NumSc-1:0]                  fifo_full;
  logic          [      NumSc-1:0]                  fifo_empty;
  cmb_port_req_t                                    fifo_push_req;

  // Slot array
  logic          [ReturnSlots-1:0]                  slot_busy_q;
  logic          [ReturnSlots-1:0]                  slot_ready_q;
  logic          [ReturnSlots-1:0]                  slot_head_q;
  logic          [ReturnSlots-1:0]                  slot_youngest_q;
  logic          [ReturnSlots-1:0]                  slot_sc_q;
  logic          [ReturnSlots-1:0][     AxiIdW-1:0] slot_id_q;
  logic          [ReturnSlots-1:0][ReturnSlotW-1:0] slot_next_q;
  cmb_resp_e     [ReturnSlots-1:0]                  slot_resp_q;
  beats_t        [ReturnSlots-1:0]                  slot_beats_q;

  logic                                             alloc_fire;
  logic                                             alloc_free_any;
  logic          [ReturnSlotW-1:0]                  alloc_idx;
  beats_t                                           alloc_beats;
  logic          [ReturnSlots-1:0]                  alloc_match;
  logic                                             alloc_linked;

  logic          [ReturnSlots-1:0]                  leave_onehot;
  logic                                             leave_valid;
  logic          [ReturnSlotW-1:0]                  leave_idx;
  logic          [ReturnSlots-1:0]                  handoff_onehot;

  // Load of the output buffer
  logic          [ReturnSlots-1:0]                  pick_candidate;
  logic          [ReturnSlots-1:0]                  pick_mask_q;
  logic                                             pick_valid;
  logic          [ReturnSlotW-1:0]                  pick_idx;
  logic                                             pick_fire;
  logic          [      NumSc-1:0]                  bypass_candidate;
  logic                                             bypass_fire;
  logic                                             bypass_sc;
  logic          [ReturnSlotW-1:0]                  bypass_idx;

  logic                                             inflight_q;
  out_meta_t                                        inflight_meta_q;
  logic                                             inflight_sc_q;
  logic                                             inflight_zero_q;

  logic          [      NumSc-1:0]                  bank_en;
  logic          [      NumSc-1:0][      LineW-1:0] bank_rdata;

  logic          [   OutLines-1:0]                  out_valid_q;
  out_meta_t     [   OutLines-1:0]                  out_meta_q;
  logic          [   OutLines-1:0][      LineW-1:0] out_data_q;
  logic                                             out_read_ptr_q;
  logic                                             out_write_ptr_q;
  logic          [            1:0]                  out_count;
  logic                                             out_write;
  out_meta_t                                        out_write_meta;
  logic          [      LineW-1:0]                  out_write_data;
  out_meta_t                                        out_head;
  logic                                             out_beat;
  logic                                             out_pop;

  // AR split and map
  assign s_axi_arready = cfg.traffic_enable && split_burst_ready;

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

  cmb_addr_map u_map (
      .cfg           (cfg),
      .split_map_line(split_run_line),
      .map_split_addr(map_split_addr)
  );

  // Slot reservation
  assign alloc_free_any = !(&slot_busy_q);
  assign alloc_idx = first_set(~slot_busy_q);
  assign alloc_fire = split_run_valid && alloc_free_any &&
      (map_split_addr.out_of_range || !fifo_full[map_split_addr.sc]);

  assign alloc_beats.off = split_run_off;
  assign alloc_beats.size = split_run_size;
  assign alloc_beats.wmask = split_run_wmask;
  assign alloc_beats.count = split_run_count;
  assign alloc_beats.last = split_run_last;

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
  always_comb begin
    fifo_push_req = '0;
    fifo_push_req.port = PortIndex[PortW-1:0];
    fifo_push_req.rslot = alloc_idx;
    fifo_push_req.qos = split_run_qos;
    fifo_push_req.line = split_run_line;
  end

  for (genvar s = 0; s < NumSc; s++) begin : g_fifo
    assign fifo_push[s] = alloc_fire && !map_split_addr.out_of_range &&
        (map_split_addr.sc == 1'(s));

    cmb_line_fifo #(
        .Width($bits(cmb_port_req_t)),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fifo_push[s]),
        .push_data(fifo_push_req),
        .full     (fifo_full[s]),
        .pop_valid(port_arb_rd_valid[s]),
        .pop_data (port_arb_rd_req[s]),
        .pop_ready(arb_port_rd_ready[s]),
        .empty    (fifo_empty[s])
    );
  end

  // Output buffer load. Stored lines that head their chain are picked round
  // robin and read from their bank unless the subchannel writes it this cycle.
  // A returning head line goes straight in when nothing was picked.
  always_comb begin
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      pick_candidate[t] = slot_busy_q[t] && slot_ready_q[t] && slot_head_q[t] &&
          ((slot_resp_q[t] == RESP_DECERR) || !dp_port_ret[slot_sc_q[t]].valid);
    end
  end

  assign pick_valid = |pick_candidate;
  assign pick_idx = (|(pick_candidate & pick_mask_q)) ? first_set(
      pick_candidate & pick_mask_q
  ) : first_set(
      pick_candidate
  );

  assign out_count = 2'(out_valid_q[0]) + 2'(out_valid_q[1]);
  assign pick_fire = pick_valid && (out_count + 2'(inflight_q) <= 2'd1 + 2'(out_pop));

  for (genvar s = 0; s < NumSc; s++) begin : g_bypass
    assign bypass_candidate[s] = dp_port_ret[s].valid && slot_head_q[dp_port_ret[s].rslot];
  end

  assign bypass_fire = !pick_valid && !inflight_q && (|bypass_candidate) &&
      ((out_count < 2'd2) || out_pop);
  assign bypass_sc = !bypass_candidate[0];
  assign bypass_idx = dp_port_ret[bypass_sc].rslot;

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

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q     <= '0;
      slot_ready_q    <= '0;
      slot_head_q     <= '0;
      slot_youngest_q <= '0;
      slot_sc_q       <= '0;
      slot_id_q       <= '0;
      slot_next_q     <= '0;
      slot_resp_q     <= {ReturnSlots{RESP_OKAY}};
      slot_beats_q    <= '0;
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
          slot_next_q[t] <= alloc_idx;
        end
      end

      for (int unsigned s = 0; s < NumSc; s++) begin
        if (dp_port_ret[s].valid) begin
          slot_ready_q[dp_port_ret[s].rslot] <= 1'b1;
          slot_resp_q[dp_port_ret[s].rslot]  <= dp_port_ret[s].resp;
        end
      end

      if (alloc_fire) begin
        slot_busy_q[alloc_idx] <= 1'b1;
        slot_ready_q[alloc_idx] <= map_split_addr.out_of_range;
        slot_head_q[alloc_idx] <= !alloc_linked;
        slot_youngest_q[alloc_idx] <= 1'b1;
        slot_sc_q[alloc_idx] <= map_split_addr.sc;
        slot_id_q[alloc_idx] <= split_run_id;
        slot_resp_q[alloc_idx] <= map_split_addr.out_of_range ? RESP_DECERR : RESP_OKAY;
        slot_beats_q[alloc_idx] <= alloc_beats;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_mask_q <= '0;
    end else if (pick_fire) begin
      pick_mask_q <= ~((ReturnSlots'(2) << pick_idx) - 1'b1);
    end
  end

  // Return banks, written by the subchannels with priority
  for (genvar s = 0; s < NumSc; s++) begin : g_bank
    assign bank_en[s] = dp_port_ret[s].valid ||
        (pick_fire && (slot_sc_q[pick_idx] == 1'(s)) && (slot_resp_q[pick_idx] != RESP_DECERR));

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

  // Bank read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q      <= 1'b0;
      inflight_meta_q <= '0;
      inflight_sc_q   <= 1'b0;
      inflight_zero_q <= 1'b0;
    end else begin
      inflight_q <= pick_fire;
      if (pick_fire) begin
        inflight_meta_q.id    <= slot_id_q[pick_idx];
        inflight_meta_q.resp  <= slot_resp_q[pick_idx];
        inflight_meta_q.beats <= slot_beats_q[pick_idx];
        inflight_sc_q         <= slot_sc_q[pick_idx];
        inflight_zero_q       <= slot_resp_q[pick_idx] == RESP_DECERR;
      end
    end
  end

  // Output buffer write
  always_comb begin
    out_write = inflight_q || bypass_fire;
    if (inflight_q) begin
      out_write_meta = inflight_meta_q;
      out_write_data = inflight_zero_q ? '0 : bank_rdata[inflight_sc_q];
    end else begin
      out_write_meta.id    = slot_id_q[bypass_idx];
      out_write_meta.resp  = dp_port_ret[bypass_sc].resp;
      out_write_meta.beats = slot_beats_q[bypass_idx];
      out_write_data       = dp_port_ret[bypass_sc].data;
    end
  end

  // R beats
  assign out_head = out_meta_q[out_read_ptr_q];
  assign out_beat = s_axi_rvalid && s_axi_rready;
  assign out_pop = out_beat && (out_head.beats.count == 7'd1);

  assign s_axi_rvalid = out_valid_q[out_read_ptr_q];
  assign s_axi_rid = out_head.id;
  assign s_axi_rresp = out_head.resp;
  assign s_axi_rlast = out_head.beats.last && (out_head.beats.count == 7'd1);
  assign s_axi_rdata = out_head.beats.off[LineOffsetW-1] ?
      out_data_q[out_read_ptr_q][LineW-1:AxiDataW] : out_data_q[out_read_ptr_q][AxiDataW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q     <= '0;
      out_meta_q      <= '0;
      out_read_ptr_q  <= 1'b0;
      out_write_ptr_q <= 1'b0;
    end else begin
      if (out_beat) begin
        if (out_pop) begin
          out_valid_q[out_read_ptr_q] <= 1'b0;
          out_read_ptr_q <= !out_read_ptr_q;
        end else begin
          out_meta_q[out_read_ptr_q].beats.count <= out_head.beats.count - 1'b1;
          out_meta_q[out_read_ptr_q].beats.off <= next_offset(
              out_head.beats.off, out_head.beats.size, out_head.beats.wmask
          );
        end
      end
      if (out_write) begin
        out_valid_q[out_write_ptr_q] <= 1'b1;
        out_meta_q[out_write_ptr_q] <= out_write_meta;
        out_write_ptr_q <= !out_write_ptr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_write) begin
      out_data_q[out_write_ptr_q] <= out_write_data;
    end
  end

  assign rd_idle = split_idle && (&fifo_empty) && !(|slot_busy_q) && !inflight_q && !(|out_valid_q);

endmodule
