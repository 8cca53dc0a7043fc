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
  logic [1:0] id_busy;
  logic [1:0] id_heads_ok;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      int heads;
      heads = 0;
      id_busy[i] = 1'b0;
      for (int t = 0; t < ReturnSlots; t++) begin
        if (u_rd.slot_busy_q[t] && !(u_rd.out_valid_q && u_rd.out_slot_q == ReturnSlotW'(t)) &&
            u_rd.slot_key_q[t] == 4'(i)) begin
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

endmodule
