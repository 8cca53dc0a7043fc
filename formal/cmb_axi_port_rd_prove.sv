// Formal harness of the port read side: same-ID order over four subchannels
module cmb_axi_port_rd_prove
  import cmb_pkg::*;
#(
    parameter  int unsigned NumSc = 4,
    localparam int unsigned ScW   = $clog2(NumSc)
) (
    input logic clk,

    input logic             arvalid,
    input logic             arid_bit,
    input logic [      4:0] arline,
    input logic             arlong,
    input logic             rready,
    input logic [NumSc-1:0] fifo_ready,

    input logic [NumSc-1:0]                  ret_valid,
    input logic [NumSc-1:0][ReturnSlotW-1:0] ret_slot
);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Line bits 1:0 pick the subchannel (bit 1 the channel), and lines from 16
  // up are out of range. Line bits 2 and 3 mark the two tracked lines.
  cmb_cfg_t cfg;

  always_comb begin
    cfg                = '0;
    cfg.traffic_enable = 1'b1;
    cfg.capacity       = (LineAddrW + 1)'(16);
  end

  // AR: full-width INCR bursts of one or two lines, IDs 0 and 1
  logic [AxiAddrW-1:0] araddr;
  logic [ AxiLenW-1:0] arlen;
  logic [  AxiIdW-1:0] arid;
  logic                arready;

  assign araddr = AxiAddrW'({arline, 6'b0});
  assign arlen  = arlong ? AxiLenW'(3) : AxiLenW'(1);
  assign arid   = AxiIdW'(arid_bit);

  logic                         rvalid;
  logic          [  AxiIdW-1:0] rid;
  logic          [AxiDataW-1:0] rdata;
  logic          [         1:0] rresp;
  logic                         rlast;

  cmb_port_req_t [   NumSc-1:0] req;
  logic          [   NumSc-1:0] req_valid;
  cmb_ret_t      [   NumSc-1:0] ret;
  logic                         idle;

  cmb_axi_port_rd #(
      .PortIndex(0),
      .NumSc    (NumSc)
  ) u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .sc_mask          ({LineAddrW'(2), LineAddrW'(1)}),
      .traffic_ready    (1'b1),
      .s_axi_arvalid    (arvalid),
      .s_axi_arready    (arready),
      .s_axi_arid       (arid),
      .s_axi_araddr     (araddr),
      .s_axi_arlen      (arlen),
      .s_axi_arsize     (3'd5),
      .s_axi_arburst    (2'(BURST_INCR)),
      .s_axi_arqos      ('0),
      .s_axi_rvalid     (rvalid),
      .s_axi_rready     (rready),
      .s_axi_rid        (rid),
      .s_axi_rdata      (rdata),
      .s_axi_rresp      (rresp),
      .s_axi_rlast      (rlast),
      .port_arb_rd_req  (req),
      .port_arb_rd_valid(req_valid),
      .arb_port_rd_ready(fifo_ready),
      .dp_port_ret      (ret),
      .rd_idle          (idle)
  );

  // Tracked lines: A is a one-line burst, B a later one-line burst of the same ID
  logic ar_fire;
  logic mark_a;
  logic mark_b;
  logic a_seen_q;
  logic b_seen_q;
  logic a_done_q;
  logic id_a_q;
  logic b_sent_q;
  logic b_done_q;
  logic [ReturnSlotW-1:0] b_slot_q;
  logic b_on_r;

  assign ar_fire = arvalid && arready;
  assign mark_a  = arline[3:2] == 2'b01;
  assign mark_b  = arline[3:2] == 2'b10;

  always_comb begin
    if (rst_n && ar_fire) begin
      assume (arline[3:2] != 2'b11);
      assume (!(mark_a || mark_b) || (!arlong && !arline[4]));
      assume (!arlong || arline[1:0] != 2'b11);
      assume (!mark_a || !a_seen_q);
      assume (!mark_b || (a_seen_q && !b_seen_q && arid_bit == id_a_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_seen_q <= 1'b0;
      b_seen_q <= 1'b0;
      a_done_q <= 1'b0;
      b_done_q <= 1'b0;
      id_a_q   <= 1'b0;
    end else begin
      if (ar_fire && mark_a) begin
        a_seen_q <= 1'b1;
        id_a_q   <= arid_bit;
      end
      if (ar_fire && mark_b) b_seen_q <= 1'b1;
      if (rvalid && rready && rlast && rresp == 2'(RESP_SLVERR)) a_done_q <= 1'b1;
      if (b_on_r && rready && rlast) b_done_q <= 1'b1;
    end
  end

  // B is recognized on R by its return slot, taken as its request leaves
  assign b_on_r = rvalid && b_sent_q && !b_done_q && (u_rd.out_slot_q == b_slot_q);

  // Subchannel model: a popped line comes back on its own subchannel in any
  // order, A's line with SLVERR as its marker
  logic      [ReturnSlots-1:0]          pending_q;
  logic      [ReturnSlots-1:0][ScW-1:0] pending_sc_q;
  logic      [ReturnSlots-1:0]          pending_a_q;
  cmb_resp_e [      NumSc-1:0]          ret_resp;

  always_comb begin
    for (int s = 0; s < NumSc; s++) begin
      if (rst_n && ret_valid[s]) begin
        assume (pending_q[ret_slot[s]] && pending_sc_q[ret_slot[s]] == ScW'(s));
      end
      ret_resp[s] = pending_a_q[ret_slot[s]] ? RESP_SLVERR : RESP_OKAY;
      ret[s] = '0;
      ret[s].valid = ret_valid[s];
      ret[s].port = '0;
      ret[s].rslot = ret_slot[s];
      ret[s].resp = ret_resp[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      b_sent_q  <= 1'b0;
      b_slot_q  <= '0;
    end else begin
      for (int s = 0; s < NumSc; s++) begin
        if (ret_valid[s]) pending_q[ret_slot[s]] <= 1'b0;
        if (req_valid[s] && fifo_ready[s]) begin
          pending_q[req[s].rslot]    <= 1'b1;
          pending_sc_q[req[s].rslot] <= ScW'(s);
          pending_a_q[req[s].rslot]  <= req[s].line[2];
          if (req[s].line[3]) begin
            b_sent_q <= 1'b1;
            b_slot_q <= req[s].rslot;
          end
        end
      end
    end
  end

  // Every ID with a line waiting for R has exactly one head, counting a
  // successor that takes over in this cycle
  localparam int unsigned Keys = 2;

  logic [ReturnSlots-1:0] live;
  logic [Keys-1:0] id_busy;
  logic [Keys-1:0] id_heads_ok;

  always_comb begin
    for (int t = 0; t < ReturnSlots; t++) begin
      live[t] = u_rd.slot_busy_q[t] && !(u_rd.out_valid_q && u_rd.out_slot_q == ReturnSlotW'(t));
    end
    for (int i = 0; i < Keys; i++) begin
      int heads;
      heads = 0;
      id_busy[i] = 1'b0;
      for (int t = 0; t < ReturnSlots; t++) begin
        if (live[t] && u_rd.slot_key_q[t] == 4'(i)) begin
          id_busy[i] = 1'b1;
          heads += int'(u_rd.slot_head_q[t] || u_rd.handoff_onehot[t]);
        end
      end
      id_heads_ok[i] = id_busy[i] ? (heads == 1) : 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_same_id_order : assert (!b_on_r || a_done_q);
      a_marked_id :
      assert (!(b_on_r || (rvalid && rresp == 2'(RESP_SLVERR))) || rid == AxiIdW'(id_a_q));
      a_one_head : assert (&id_heads_ok);
      a_r_one_line : assert (!u_rd.pick_fire || !u_rd.out_valid_q || u_rd.out_pop);
    end
  end

  // Chain invariants for the unbounded proof. They are left out of the
  // bounded run, where they would only slow the solver down.
`ifdef CMB_CHAIN_INVARIANTS
  // Order reference: older_q[t][u] is set when the line in slot t was
  // allocated before the line in slot u. A new line is younger than every
  // other.
  logic [ReturnSlots-1:0][ReturnSlots-1:0] older_q;

  always_ff @(posedge clk) begin
    if (u_rd.alloc_fire) begin
      for (int t = 0; t < ReturnSlots; t++) begin
        older_q[t][u_rd.alloc_idx] <= 1'b1;
        older_q[u_rd.alloc_idx][t] <= 1'b0;
      end
    end
  end

  // A and B through the slots: allocation, pick for R and slot index
  logic a_alloc_q;
  logic a_picked_q;
  logic [ReturnSlotW-1:0] a_slot_q;
  logic b_alloc_q;
  logic b_picked_q;
  logic [ReturnSlotW-1:0] b_alloc_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_alloc_q  <= 1'b0;
      a_picked_q <= 1'b0;
      b_alloc_q  <= 1'b0;
      b_picked_q <= 1'b0;
    end else begin
      if (u_rd.alloc_fire && u_rd.split_run_line[3:2] == 2'b01) begin
        a_alloc_q <= 1'b1;
        a_slot_q  <= u_rd.alloc_idx;
      end
      if (u_rd.alloc_fire && u_rd.split_run_line[3:2] == 2'b10) begin
        b_alloc_q      <= 1'b1;
        b_alloc_slot_q <= u_rd.alloc_idx;
      end
      if (u_rd.pick_fire && a_alloc_q && u_rd.pick_idx == a_slot_q) a_picked_q <= 1'b1;
      if (u_rd.pick_fire && b_alloc_q && u_rd.pick_idx == b_alloc_slot_q) b_picked_q <= 1'b1;
    end
  end

  // Slot register files as the model sees them. The meta word is packed as
  // subchannel, DECERR, ID, offset, size, wrap mask, beat count and last.
  localparam int unsigned MetaW = ScW + 1 + AxiIdW + 23;

  logic [ReturnSlots-1:0][MetaW-1:0] meta;
  logic [ReturnSlots-1:0][ReturnSlotW-1:0] next;
  logic [MetaW-1:0] leave_meta;
  logic [MetaW-1:0] out_meta;

  always_comb begin
    for (int t = 0; t < ReturnSlots; t++) begin
      meta[t] = u_rd.u_meta.g_flops.mem_q[t];
      next[t] = u_rd.u_next.g_flops.mem_q[t];
    end
  end

  assign leave_meta = u_rd.leave_meta;
  assign out_meta   = u_rd.out_meta_q;

  function automatic logic [AxiIdW-1:0] meta_id(logic [MetaW-1:0] word);
    return word[30:23];
  endfunction

  function automatic logic meta_decerr(logic [MetaW-1:0] word);
    return word[31];
  endfunction

  function automatic logic [6:0] meta_count(logic [MetaW-1:0] word);
    return word[7:1];
  endfunction

  function automatic logic meta_last(logic [MetaW-1:0] word);
    return word[0];
  endfunction

  // Line request FIFOs, two entries each
  localparam int unsigned Entries = NumSc * 2;
  localparam int unsigned EntryW = ReturnSlotW + AxiQosW + LineAddrW;

  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][EntryW-1:0] entry;
  logic [Entries-1:0][ReturnSlotW-1:0] entry_slot;
  logic [NumSc-1:0] fifo_ok;

  for (genvar s = 0; s < NumSc; s++) begin : g_fifo_view
    logic [1:0] count;
    logic read_ptr;
    logic write_ptr;

    assign count = u_rd.g_fifo[s].u_fifo.count_q;
    assign read_ptr = u_rd.g_fifo[s].u_fifo.read_ptr_q;
    assign write_ptr = u_rd.g_fifo[s].u_fifo.write_ptr_q;
    assign fifo_ok[s] = count <= 2'd2 && write_ptr == (read_ptr ^ count[0]);

    for (genvar e = 0; e < 2; e++) begin : g_entry
      assign entry_valid[2*s+e] = count > 2'(e);
      assign entry[2*s+e] = u_rd.g_fifo[s].u_fifo.g_flops.data_q[read_ptr^1'(e)];
      assign entry_slot[2*s+e] = entry[2*s+e][EntryW-1-:ReturnSlotW];
    end
  end

  // Chain invariants. Each holds in every reachable state and together they
  // are inductive, so the order and head properties hold at any depth.
  logic [ReturnSlots-1:0] slot_ok;
  logic [ReturnSlots-1:0] chain_ok;
  logic [ReturnSlots-1:0] order_ok;
  logic [ReturnSlots-1:0] none_older;
  logic [Keys-1:0] youngest_ok;
  logic [Entries-1:0] entry_ok;
  logic entries_unique;
  logic out_ok;
  logic split_ok;
  logic [19:0] marks_ok;

  // The waiting lines are in a strict total order, and each chain links
  // every line to the next younger line of its key
  logic [ReturnSlots-1:0][ReturnSlots-1:0] older_column;
  logic [ReturnSlots-1:0][ReturnSlots-1:0] same_key;
  logic [ReturnSlots-1:0][ReturnSlots-1:0] not_transitive;
  logic [ReturnSlots-1:0] none_younger;
  logic [ReturnSlots-1:0] between;

  for (genvar t = 0; t < ReturnSlots; t++) begin : g_order
    localparam logic [ReturnSlots-1:0] Self = ReturnSlots'(1) << t;

    for (genvar u = 0; u < ReturnSlots; u++) begin : g_pair
      localparam logic [ReturnSlots-1:0] Other = ReturnSlots'(1) << u;

      assign older_column[t][u] = older_q[u][t];
      assign same_key[t][u] = live[u] && u_rd.slot_key_q[u] == u_rd.slot_key_q[t] && u != t;
      assign not_transitive[t][u] = live[t] && live[u] && u != t && older_q[t][u] &&
          |(older_q[u] & ~older_q[t] & live & ~Self & ~Other);
    end

    assign order_ok[t] = !live[t] ||
        (!(|((older_q[t] ~^ older_column[t]) & live & ~Self)) && !(|not_transitive[t]));
    assign none_older[t] = !(|(older_column[t] & same_key[t]));
    assign none_younger[t] = !(|(older_q[t] & same_key[t]));
    assign between[t] = |(older_q[t] & same_key[t] & older_column[next[t]] &
                          ~(ReturnSlots'(1) << next[t]));
  end

  always_comb begin
    for (int t = 0; t < ReturnSlots; t++) begin
      logic [3:0] key;
      logic a_here;
      key = u_rd.slot_key_q[t];
      a_here = a_alloc_q && !a_picked_q && a_slot_q == ReturnSlotW'(t);

      // Slot flags and payload
      slot_ok[t] = (!u_rd.slot_head_q[t] || live[t]) && (!u_rd.slot_youngest_q[t] || live[t]) &&
          (!u_rd.slot_busy_q[t] || (key < 4'(Keys) && meta_id(meta[t]) == AxiIdW'(key) &&
                                    meta_count(meta[t]) == 7'd2)) &&
          (!pending_q[t] || (live[t] && !u_rd.slot_ready_q[t] && !meta_decerr(meta[t]) &&
                             pending_a_q[t] == a_here)) &&
          (!(u_rd.slot_busy_q[t] && u_rd.slot_ready_q[t] && !meta_decerr(meta[t])) ||
           u_rd.slot_error_q[t] == (a_alloc_q && !a_done_q && a_slot_q == ReturnSlotW'(t)));

      chain_ok[t] = !live[t] ||
          ((none_older[t] == (u_rd.slot_head_q[t] || u_rd.handoff_onehot[t])) &&
           (none_younger[t] == u_rd.slot_youngest_q[t]) &&
           (u_rd.slot_youngest_q[t] ||
            (live[next[t]] && u_rd.slot_key_q[next[t]] == key && next[t] != ReturnSlotW'(t) &&
             older_q[t][next[t]] && !between[t])));
    end

    for (int i = 0; i < Keys; i++) begin
      logic found;
      found = 1'b0;
      for (int t = 0; t < ReturnSlots; t++) begin
        if (live[t] && u_rd.slot_key_q[t] == 4'(i) && u_rd.slot_youngest_q[t]) found = 1'b1;
      end
      youngest_ok[i] = !id_busy[i] || found;
    end

    // FIFO entries: a waiting slot that is not yet returned, marked as A or B
    // exactly when it is theirs, and no slot twice
    for (int e = 0; e < Entries; e++) begin
      logic [ReturnSlotW-1:0] slot;
      slot = entry_slot[e];
      entry_ok[e] = !entry_valid[e] ||
          (live[slot] && !u_rd.slot_ready_q[slot] && !pending_q[slot] && !meta_decerr(meta[slot]) &&
           entry[e][2] == (a_alloc_q && !a_picked_q && a_slot_q == slot) &&
           entry[e][3] == (b_alloc_q && !b_picked_q && b_alloc_slot_q == slot));
    end
    entries_unique = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      for (int f = e + 1; f < Entries; f++) begin
        if (entry_valid[e] && entry_valid[f] && entry_slot[e] == entry_slot[f]) entries_unique = 1'b0;
      end
    end

    // Line on R and the words read for it
    out_ok = (!u_rd.out_first_q || u_rd.out_valid_q) &&
        (!u_rd.handoff_valid_q || (live[u_rd.handoff_idx] && !u_rd.slot_head_q[u_rd.handoff_idx])) &&
        (!u_rd.out_valid_q ||
         (u_rd.slot_busy_q[u_rd.out_slot_q] && u_rd.slot_ready_q[u_rd.out_slot_q] &&
          !u_rd.slot_head_q[u_rd.out_slot_q] && !u_rd.slot_youngest_q[u_rd.out_slot_q] &&
          (u_rd.out_first_q ? leave_meta == meta[u_rd.out_slot_q] :
           (meta_id(out_meta) == meta_id(meta[u_rd.out_slot_q]) &&
            meta_decerr(out_meta) == meta_decerr(meta[u_rd.out_slot_q]) &&
            meta_last(out_meta) == meta_last(meta[u_rd.out_slot_q]) &&
            (meta_count(out_meta) == 7'd1 || meta_count(out_meta) == 7'd2))) &&
          (meta_decerr(meta[u_rd.out_slot_q]) ||
           u_rd.out_error_q == (a_picked_q && !a_done_q))));

    // Splitter: full-width INCR from a line start, A and B one line each
    split_ok = !u_rd.u_split.current_valid_q ||
        (u_rd.u_split.current_q.size == 3'd5 && u_rd.u_split.current_q.off == '0 &&
         !u_rd.u_split.current_q.single && u_rd.u_split.current_q.incr &&
         u_rd.u_split.current_q.user[AxiQosW-1:0] == '0 &&
         u_rd.u_split.current_q.user[AxiQosW+:AxiIdW] < AxiIdW'(2) &&
         (u_rd.u_split.current_q.remaining == 9'd2 || u_rd.u_split.current_q.remaining == 9'd4) &&
         u_rd.u_split.current_q.line[LineAddrW-1:5] == '0 &&
         u_rd.u_split.current_q.line[3:2] != 2'b11 &&
         (u_rd.u_split.current_q.remaining == 9'd2 || u_rd.u_split.current_q.line[1:0] != 2'b11) &&
         (u_rd.u_split.current_q.line[3:2] == 2'b00 ||
          (u_rd.u_split.current_q.remaining == 9'd2 && !u_rd.u_split.current_q.line[4] &&
           u_rd.u_split.current_q.user[AxiQosW+:AxiIdW] == AxiIdW'(id_a_q))) &&
         (u_rd.u_split.current_q.line[3:2] != 2'b01 || (a_seen_q && !a_alloc_q)) &&
         (u_rd.u_split.current_q.line[3:2] != 2'b10 || (b_seen_q && !b_alloc_q)));

    // A and B from acceptance to their last beat. B sits behind A in its
    // chain while A waits, so it cannot be picked before A has left.
    marks_ok = {
        (!b_seen_q || a_seen_q),
        (!b_alloc_q || a_alloc_q),
        (!a_alloc_q || a_seen_q),
        (!b_alloc_q || b_seen_q),
        (!a_picked_q || a_alloc_q),
        (!b_picked_q || b_alloc_q),
        (!a_done_q || a_picked_q),
        (!b_done_q || b_picked_q),
        (!b_picked_q || a_done_q),
        (!b_sent_q || (b_alloc_q && b_slot_q == b_alloc_slot_q)),
        (!b_picked_q || b_sent_q),
        (!(a_seen_q && !a_alloc_q) ||
         (u_rd.u_split.current_valid_q && u_rd.u_split.current_q.line[3:2] == 2'b01)),
        (!(b_seen_q && !b_alloc_q) ||
         (u_rd.u_split.current_valid_q && u_rd.u_split.current_q.line[3:2] == 2'b10)),
        (!(a_alloc_q && !a_picked_q) || live[a_slot_q]),
        (!(a_alloc_q && !a_done_q) ||
         (u_rd.slot_key_q[a_slot_q] == 4'(id_a_q) && meta_last(meta[a_slot_q]) &&
          !meta_decerr(meta[a_slot_q]))),
        (!(b_alloc_q && !b_picked_q) ||
         (live[b_alloc_slot_q] &&
          (b_sent_q || (!u_rd.slot_ready_q[b_alloc_slot_q] && !pending_q[b_alloc_slot_q])))),
        (!(b_alloc_q && !b_done_q) ||
         (u_rd.slot_key_q[b_alloc_slot_q] == 4'(id_a_q) && meta_last(meta[b_alloc_slot_q]) &&
          !meta_decerr(meta[b_alloc_slot_q]))),
        (!(a_picked_q && !a_done_q) || (u_rd.out_valid_q && u_rd.out_slot_q == a_slot_q)),
        (!(b_picked_q && !b_done_q) || (u_rd.out_valid_q && u_rd.out_slot_q == b_alloc_slot_q)),
        (!(a_alloc_q && !a_picked_q && b_alloc_q) ||
         (a_slot_q != b_alloc_slot_q && older_q[a_slot_q][b_alloc_slot_q]))
    };
  end

  // The invariants are checked in the same step as the state they constrain,
  // so that the induction can assume them at once.
  always_comb begin
    if (rst_n) begin
      a_pick_oldest : assert (!u_rd.pick_fire || none_older[u_rd.pick_idx]);

      a_slot_flags : assert (&slot_ok);
      a_chain : assert (&chain_ok);
      a_order : assert (&order_ok);
      a_youngest : assert (&youngest_ok);
      a_fifo_pointers : assert (&fifo_ok);
      a_fifo_entries : assert (&entry_ok && entries_unique);
      a_out_line : assert (out_ok);
      a_split_run : assert (split_ok);
      a_marks : assert (&marks_ok);
    end
  end

`endif

endmodule
