// Test-plan cover points, seen at the controller ports only
module cmb_cover
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic          [NumPorts-1:0]               s_axi_awvalid,
    input logic          [NumPorts-1:0]               s_axi_awready,
    input logic          [NumPorts-1:0][ AxiLenW-1:0] s_axi_awlen,
    input logic          [NumPorts-1:0][         2:0] s_axi_awsize,
    input logic          [NumPorts-1:0][         1:0] s_axi_awburst,
    input logic          [NumPorts-1:0]               s_axi_wvalid,
    input logic          [NumPorts-1:0]               s_axi_wready,
    input logic          [NumPorts-1:0][AxiStrbW-1:0] s_axi_wstrb,
    input logic          [NumPorts-1:0]               s_axi_bvalid,
    input logic          [NumPorts-1:0]               s_axi_bready,
    input logic          [NumPorts-1:0][         1:0] s_axi_bresp,
    input logic          [NumPorts-1:0]               s_axi_arvalid,
    input logic          [NumPorts-1:0]               s_axi_arready,
    input logic          [NumPorts-1:0][ AxiLenW-1:0] s_axi_arlen,
    input logic          [NumPorts-1:0][         2:0] s_axi_arsize,
    input logic          [NumPorts-1:0][         1:0] s_axi_arburst,
    input logic          [NumPorts-1:0]               s_axi_rvalid,
    input logic          [NumPorts-1:0]               s_axi_rready,
    input logic          [NumPorts-1:0][         1:0] s_axi_rresp,
    input logic          [NumPorts-1:0]               s_axi_rlast,
    input cmb_slot_vec_t [   NumSc-1:0]               phy_slot,
    input logic          [   NumSc-1:0]               phy_rddata_valid
);

  localparam int unsigned OpenW = 16;
  localparam logic [2:0] FullSize = 3'd5;

  // Handshakes per port
  logic [NumPorts-1:0] aw_fire;
  logic [NumPorts-1:0] w_fire;
  logic [NumPorts-1:0] b_fire;
  logic [NumPorts-1:0] ar_fire;
  logic [NumPorts-1:0] r_last_fire;

  assign aw_fire = s_axi_awvalid & s_axi_awready;
  assign w_fire = s_axi_wvalid & s_axi_wready;
  assign b_fire = s_axi_bvalid & s_axi_bready;
  assign ar_fire = s_axi_arvalid & s_axi_arready;
  assign r_last_fire = s_axi_rvalid & s_axi_rready & s_axi_rlast;

  // Bursts open per port, to tell which port a read word can belong to
  logic [NumPorts-1:0][OpenW-1:0] rd_open_q;
  logic [NumPorts-1:0][OpenW-1:0] wr_open_q;
  logic [NumPorts-1:0]            rd_open;
  logic [NumPorts-1:0]            wr_open;

  for (genvar p = 0; p < NumPorts; p++) begin : g_open
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_open_q[p] <= '0;
        wr_open_q[p] <= '0;
      end else begin
        rd_open_q[p] <= rd_open_q[p] + OpenW'(ar_fire[p]) - OpenW'(r_last_fire[p]);
        wr_open_q[p] <= wr_open_q[p] + OpenW'(aw_fire[p]) - OpenW'(b_fire[p]);
      end
    end

    assign rd_open[p] = rd_open_q[p] != '0;
    assign wr_open[p] = wr_open_q[p] != '0;
  end

  // Events of the cycle, any port. Burst code 3 and sizes above 32 bytes are illegal on a
  // 256-bit port, so their bits get no cover point.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] aw_burst_seen;
  logic [3:0] ar_burst_seen;
  logic [7:0] aw_size_seen;
  logic [7:0] ar_size_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] wrap_len_seen;
  logic       narrow_write;
  logic       partial_strobe;
  logic       b_decerr;
  logic       r_decerr;
  logic       r_slverr;
  logic       r_stall;
  logic       b_stall;

  always_comb begin
    aw_burst_seen = '0;
    ar_burst_seen = '0;
    aw_size_seen = '0;
    ar_size_seen = '0;
    wrap_len_seen = '0;
    narrow_write = 1'b0;
    partial_strobe = 1'b0;
    b_decerr = 1'b0;
    r_decerr = 1'b0;
    r_slverr = 1'b0;
    r_stall = 1'b0;
    b_stall = 1'b0;
    for (int p = 0; p < int'(NumPorts); p++) begin
      if (aw_fire[p]) begin
        aw_burst_seen[s_axi_awburst[p]] = 1'b1;
        aw_size_seen[s_axi_awsize[p]]   = 1'b1;
        if (s_axi_awsize[p] != FullSize) narrow_write = 1'b1;
      end
      if (ar_fire[p]) begin
        ar_burst_seen[s_axi_arburst[p]] = 1'b1;
        ar_size_seen[s_axi_arsize[p]]   = 1'b1;
      end

      // WRAP bursts of 2, 4, 8 and 16 beats on either channel
      for (int k = 0; k < 4; k++) begin
        if (aw_fire[p] && s_axi_awburst[p] == BURST_WRAP && s_axi_awlen[p] == AxiLenW'((2 << k) - 1))
          wrap_len_seen[k] = 1'b1;
        if (ar_fire[p] && s_axi_arburst[p] == BURST_WRAP && s_axi_arlen[p] == AxiLenW'((2 << k) - 1))
          wrap_len_seen[k] = 1'b1;
      end

      if (w_fire[p] && s_axi_wstrb[p] != '1) partial_strobe = 1'b1;
      if (b_fire[p] && s_axi_bresp[p] == RESP_DECERR) b_decerr = 1'b1;
      if (s_axi_rvalid[p] && s_axi_rready[p] && s_axi_rresp[p] == RESP_DECERR) r_decerr = 1'b1;
      if (s_axi_rvalid[p] && s_axi_rready[p] && s_axi_rresp[p] == RESP_SLVERR) r_slverr = 1'b1;
      if (s_axi_rvalid[p] && !s_axi_rready[p]) r_stall = 1'b1;
      if (s_axi_bvalid[p] && !s_axi_bready[p]) b_stall = 1'b1;
    end
  end

  // Slots of the cycle, either subchannel
  logic refab_slot;
  logic wr_ap_slot;

  always_comb begin
    refab_slot = 1'b0;
    wr_ap_slot = 1'b0;
    for (int s = 0; s < int'(NumSc); s++) begin
      for (int k = 0; k < int'(SlotsPerCycle); k++) begin
        if (phy_slot[s][k].valid && phy_slot[s][k].cmd == CMD_REFAB) refab_slot = 1'b1;
        if (phy_slot[s][k].valid && phy_slot[s][k].cmd == CMD_WR && phy_slot[s][k].ap)
          wr_ap_slot = 1'b1;
      end
    end
  end

  // Both subchannels return a read word while exactly one port has reads open and no port
  // waits for a B. The words can then only belong to that port, except for a patrol scrub
  // read, which the ports do not show.
  logic both_return_one_port;

  assign both_return_one_port = &phy_rddata_valid && $onehot(rd_open) && !(|wr_open);

  // Burst types
  cov_aw_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) aw_burst_seen[BURST_FIXED]);
  cov_aw_incr :
  cover property (@(posedge clk) disable iff (!rst_n) aw_burst_seen[BURST_INCR]);
  cov_aw_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) aw_burst_seen[BURST_WRAP]);
  cov_ar_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) ar_burst_seen[BURST_FIXED]);
  cov_ar_incr :
  cover property (@(posedge clk) disable iff (!rst_n) ar_burst_seen[BURST_INCR]);
  cov_ar_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) ar_burst_seen[BURST_WRAP]);

  // Burst sizes, 1 to 32 bytes
  cov_aw_size_1 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[0]);
  cov_aw_size_2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[1]);
  cov_aw_size_4 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[2]);
  cov_aw_size_8 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[3]);
  cov_aw_size_16 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[4]);
  cov_aw_size_32 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[5]);
  cov_ar_size_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[0]);
  cov_ar_size_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[1]);
  cov_ar_size_4 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[2]);
  cov_ar_size_8 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[3]);
  cov_ar_size_16 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[4]);
  cov_ar_size_32 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[5]);

  // WRAP lengths
  cov_wrap_len_2 :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_len_seen[0]);
  cov_wrap_len_4 :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_len_seen[1]);
  cov_wrap_len_8 :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_len_seen[2]);
  cov_wrap_len_16 :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_len_seen[3]);

  // Writes
  cov_narrow_write :
  cover property (@(posedge clk) disable iff (!rst_n) narrow_write);
  cov_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) partial_strobe);

  // Error responses
  cov_b_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) b_decerr);
  cov_r_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) r_decerr);
  cov_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) r_slverr);

  // Return paths and backpressure
  cov_both_sc_one_port :
  cover property (@(posedge clk) disable iff (!rst_n) both_return_one_port);
  cov_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) r_stall);
  cov_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) b_stall);

  // Command slots
  cov_refab_slot :
  cover property (@(posedge clk) disable iff (!rst_n) refab_slot);
  cov_wr_ap_slot :
  cover property (@(posedge clk) disable iff (!rst_n) wr_ap_slot);

endmodule

bind cmb_ddrc cmb_cover #(
    .NumPorts(NumPorts)
) u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_awlen     (s_axi_awlen),
    .s_axi_awsize    (s_axi_awsize),
    .s_axi_awburst   (s_axi_awburst),
    .s_axi_wvalid    (s_axi_wvalid),
    .s_axi_wready    (s_axi_wready),
    .s_axi_wstrb     (s_axi_wstrb),
    .s_axi_bvalid    (s_axi_bvalid),
    .s_axi_bready    (s_axi_bready),
    .s_axi_bresp     (s_axi_bresp),
    .s_axi_arvalid   (s_axi_arvalid),
    .s_axi_arready   (s_axi_arready),
    .s_axi_arlen     (s_axi_arlen),
    .s_axi_arsize    (s_axi_arsize),
    .s_axi_arburst   (s_axi_arburst),
    .s_axi_rvalid    (s_axi_rvalid),
    .s_axi_rready    (s_axi_rready),
    .s_axi_rresp     (s_axi_rresp),
    .s_axi_rlast     (s_axi_rlast),
    .phy_slot        (phy_slot),
    .phy_rddata_valid(phy_rddata_valid)
);
