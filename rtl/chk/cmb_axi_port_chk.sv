// Assertions of the AXI port
module cmb_axi_port_chk
  import cmb_pkg::*;
#(
    parameter int unsigned NumSc = 2
) (
    input logic clk,
    input logic rst_n,
    input logic traffic_enable,

    // AXI
    input logic                s_axi_awvalid,
    input logic                s_axi_awready,
    input logic [         2:0] s_axi_awsize,
    input logic                s_axi_wvalid,
    input logic                s_axi_wready,
    input logic                s_axi_wlast,
    input logic                s_axi_bvalid,
    input logic                s_axi_bready,
    input logic [  AxiIdW-1:0] s_axi_bid,
    input logic [         1:0] s_axi_bresp,
    input logic                s_axi_arvalid,
    input logic                s_axi_arready,
    input logic [  AxiIdW-1:0] s_axi_arid,
    input logic [ AxiLenW-1:0] s_axi_arlen,
    input logic [         2:0] s_axi_arsize,
    input logic                s_axi_rvalid,
    input logic                s_axi_rready,
    input logic [  AxiIdW-1:0] s_axi_rid,
    input logic [AxiDataW-1:0] s_axi_rdata,
    input logic [         1:0] s_axi_rresp,
    input logic                s_axi_rlast,

    // Line requests and data
    input cmb_port_req_t  [NumSc-1:0] port_arb_rd_req,
    input logic           [NumSc-1:0] port_arb_rd_valid,
    input logic           [NumSc-1:0] arb_port_rd_ready,
    input cmb_port_req_t  [NumSc-1:0] port_arb_wr_req,
    input logic           [NumSc-1:0] port_arb_wr_valid,
    input logic           [NumSc-1:0] arb_port_wr_ready,
    input cmb_fetch_req_t [NumSc-1:0] dp_port_fetch_req,
    input cmb_ret_t       [NumSc-1:0] dp_port_ret,

    // Return slots
    input logic [ReturnSlots-1:0]               slot_busy,
    input logic [ReturnSlots-1:0]               slot_ready,
    input logic [ReturnSlots-1:0][AxiIdW/2-1:0] slot_key,
    input logic [ReturnSlots-1:0]               slot_head,
    input logic [ReturnSlots-1:0]               handoff,
    input logic                                 alloc_fire,
    input logic [ReturnSlotW-1:0]               alloc_idx,
    input logic [     AxiIdW-1:0]               alloc_id,
    input logic                                 leave_valid,
    input logic [ReturnSlotW-1:0]               leave_idx,
    input logic                                 out_valid,
    input logic [ReturnSlotW-1:0]               out_slot,
    input logic                                 out_pop,

    // Internal FIFOs and write buffer
    input logic [        NumSc-1:0] rd_fifo_push,
    input logic [        NumSc-1:0] rd_fifo_full,
    input logic [        NumSc-1:0] wr_fifo_push,
    input logic [        NumSc-1:0] wr_fifo_full,
    input logic [WriteBufLines-1:0] wbuf_busy,

    // Assembly register and subchannel mask
    input logic asm_full,
    input logic traffic_ready
);

  localparam int unsigned SeqW = 32;

  // Handshake stability
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  for (genvar s = 0; s < NumSc; s++) begin : g_sc
    a_rd_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_arb_rd_valid[s] && !arb_port_rd_ready[s] |=>
        port_arb_rd_valid[s] && $stable(
        port_arb_rd_req[s]
    ));

    a_wr_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_arb_wr_valid[s] && !arb_port_wr_ready[s] |=>
        port_arb_wr_valid[s] && $stable(
        port_arb_wr_req[s]
    ));

    a_rd_fifo_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) rd_fifo_push[s] |-> !rd_fifo_full[s]);

    a_wr_fifo_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) wr_fifo_push[s] |-> !wr_fifo_full[s]);

    a_ret_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        dp_port_ret[s].valid |-> slot_busy[dp_port_ret[s].rslot] &&
        !slot_ready[dp_port_ret[s].rslot]);

    a_fetch_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        dp_port_fetch_req[s].valid |-> wbuf_busy[dp_port_fetch_req[s].wbuf]);
  end

  // Ready low in reset. With traffic off no new burst is taken, but W beats
  // of accepted bursts still are.
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_arready && !s_axi_awready && !s_axi_wready);

  a_ready_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !traffic_enable |-> !s_axi_arready && !s_axi_awready);

  // The bus is 256 bits wide
  a_arsize :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && s_axi_arready |-> s_axi_arsize <= 3'd5);

  a_awsize :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && s_axi_awready |-> s_axi_awsize <= 3'd5);

  // One fetch per cycle
  a_one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dp_port_fetch_req[0].valid && dp_port_fetch_req[1].valid));

  // A line goes to R only as the line before it finishes
  a_r_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) leave_valid |-> !out_valid || out_pop);

  // W waits while a finished line holds the assembly register
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) asm_full |-> !s_axi_wready);

  // The subchannel mask is only used with traffic enabled
  a_mask_traffic :
  assert property (@(posedge clk) disable iff (!rst_n) traffic_ready |-> traffic_enable);

  // B only after the WLAST of its burst. Both channels run in AW order, so
  // every B must find one more WLAST handshake than B handshakes before it.
  logic [SeqW-1:0] wlast_count_q;
  logic [SeqW-1:0] b_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlast_count_q <= '0;
      b_count_q     <= '0;
    end else begin
      wlast_count_q <= wlast_count_q + SeqW'(s_axi_wvalid && s_axi_wready && s_axi_wlast);
      b_count_q     <= b_count_q + SeqW'(s_axi_bvalid && s_axi_bready);
    end
  end

  a_b_after_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> wlast_count_q != b_count_q);

  // Slot conservation
  logic [SeqW-1:0] alloc_count_q;
  logic [SeqW-1:0] free_count_q;
  logic [$clog2(ReturnSlots+1)-1:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      busy_count = busy_count + slot_busy[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q <= '0;
      free_count_q  <= '0;
    end else begin
      alloc_count_q <= alloc_count_q + alloc_fire;
      free_count_q  <= free_count_q + out_pop;
    end
  end

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      SeqW'(busy_count) == alloc_count_q - free_count_q);

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !slot_busy[alloc_idx]);

  a_leave_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) leave_valid |-> slot_busy[leave_idx]);

  a_out_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> slot_busy[out_slot]);

  // Same-ID order. Every slot is stamped with its allocation number, and a
  // line may go to R only when no older line of its ID waits. The line on R
  // finishes before the picked one starts.
  logic [ReturnSlots-1:0][  SeqW-1:0] slot_seq_q;
  logic [ReturnSlots-1:0][AxiIdW-1:0] slot_id;
  logic                               older_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_seq_q <= '0;
      slot_id    <= '0;
    end else if (alloc_fire) begin
      slot_seq_q[alloc_idx] <= alloc_count_q;
      slot_id[alloc_idx]    <= alloc_id;
    end
  end

  always_comb begin
    older_held = 1'b0;
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      if (slot_busy[t] && !(out_valid && (out_slot == ReturnSlotW'(t))) &&
          (slot_id[t] == slot_id[leave_idx]) && (slot_seq_q[t] < slot_seq_q[leave_idx])) begin
        older_held = 1'b1;
      end
    end
  end

  a_same_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) leave_valid |-> !older_held);

  a_alloc_key :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |=> slot_key[$past(
      alloc_idx
  )] == $past(
      alloc_id[AxiIdW-1:AxiIdW/2] ^ alloc_id[AxiIdW/2-1:0]
  ));

  // Every ID key with a waiting line has exactly one head, counting a
  // successor about to take over, so no chain is left without one after a
  // slot goes to R while a new line links
  logic heads_ok;

  always_comb begin
    heads_ok = 1'b1;
    for (int unsigned t = 0; t < ReturnSlots; t++) begin
      int unsigned heads;
      heads = 0;
      for (int unsigned u = 0; u < ReturnSlots; u++) begin
        if (slot_busy[u] && (slot_head[u] || handoff[u]) && (slot_key[u] == slot_key[t])) heads++;
      end
      if (slot_busy[t] && !(out_valid && (out_slot == ReturnSlotW'(t))) && (heads != 1)) begin
        heads_ok = 1'b0;
      end
    end
  end

  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ok);

  // R burst lengths per ID in AR order
  int unsigned burst_beats_q  [(1<<AxiIdW)] [$];
  int unsigned beat_count_q   [  1<<AxiIdW];
  logic        rlast_expected;

  always_comb begin
    rlast_expected = 1'b0;
    if (burst_beats_q[s_axi_rid].size() != 0) begin
      rlast_expected = (beat_count_q[s_axi_rid] + 1) == burst_beats_q[s_axi_rid][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < (1 << AxiIdW); i++) begin
        burst_beats_q[i].delete();
        beat_count_q[i] <= 0;
      end
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        burst_beats_q[s_axi_arid].push_back(int'(s_axi_arlen) + 1);
      end
      if (s_axi_rvalid && s_axi_rready) begin
        if (s_axi_rlast) begin
          beat_count_q[s_axi_rid] <= 0;
          void'(burst_beats_q[s_axi_rid].pop_front());
        end else begin
          beat_count_q[s_axi_rid] <= beat_count_q[s_axi_rid] + 1;
        end
      end
    end
  end

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> burst_beats_q[s_axi_rid].size() != 0);

  a_rlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rlast == rlast_expected);

endmodule

bind cmb_axi_port cmb_axi_port_chk #(
    .NumSc(NumSc)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .traffic_enable   (cfg.traffic_enable),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_awready    (s_axi_awready),
    .s_axi_awsize     (s_axi_awsize),
    .s_axi_wvalid     (s_axi_wvalid),
    .s_axi_wready     (s_axi_wready),
    .s_axi_wlast      (s_axi_wlast),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .s_axi_arid       (s_axi_arid),
    .s_axi_arlen      (s_axi_arlen),
    .s_axi_arsize     (s_axi_arsize),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     (s_axi_rready),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rdata      (s_axi_rdata),
    .s_axi_rresp      (s_axi_rresp),
    .s_axi_rlast      (s_axi_rlast),
    .port_arb_rd_req  (port_arb_rd_req),
    .port_arb_rd_valid(port_arb_rd_valid),
    .arb_port_rd_ready(arb_port_rd_ready),
    .port_arb_wr_req  (port_arb_wr_req),
    .port_arb_wr_valid(port_arb_wr_valid),
    .arb_port_wr_ready(arb_port_wr_ready),
    .dp_port_fetch_req(dp_port_fetch_req),
    .dp_port_ret      (dp_port_ret),
    .slot_busy        (u_rd.slot_busy_q),
    .slot_ready       (u_rd.slot_ready_q),
    .slot_key         (u_rd.slot_key_q),
    .slot_head        (u_rd.slot_head_q),
    .handoff          (u_rd.handoff_onehot),
    .alloc_fire       (u_rd.alloc_fire),
    .alloc_idx        (u_rd.alloc_idx),
    .alloc_id         (u_rd.split_run_id),
    .leave_valid      (u_rd.leave_valid),
    .leave_idx        (u_rd.leave_idx),
    .out_valid        (u_rd.out_valid_q),
    .out_slot         (u_rd.out_slot_q),
    .out_pop          (u_rd.out_pop),
    .rd_fifo_push     (u_rd.fifo_push),
    .rd_fifo_full     (u_rd.fifo_full),
    .wr_fifo_push     (u_wr.fifo_push),
    .wr_fifo_full     (u_wr.fifo_full),
    .wbuf_busy        (u_wr.wbuf_busy_q),
    .asm_full         (u_wr.asm_full_q),
    .traffic_ready    (traffic_ready)
);
