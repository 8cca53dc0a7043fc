// Cumbrae-DDRC top. Up to eight AXI4 ports feed one or two DDR5 channels of
// two subchannels, each subchannel with its own queues, scheduler, timing
// engine, packer and ECC data path. The server build (Edge = 0) has four ports
// and x4 chipkill, the edge build two ports, x8 symbol mapping and 16-entry
// queues, and the two-channel build (Channels = 2) eight ports over two
// interleaved channels.
module cmb_ddrc
  import cmb_pkg::*;
#(
    parameter bit Edge = 1'b0,
    parameter int unsigned Channels = 1,
    localparam int unsigned NumPorts = build_ports(Edge, Channels),
    localparam int unsigned NumSc = build_subchannels(Channels),
    localparam int unsigned AddrW = build_axi_addr_w(Channels),
    localparam int unsigned QueueDepth = build_queue_depth(Edge)
) (
    input logic clk,
    input logic rst_n,
    input logic por_n,

    // AXI4 write address
    input  logic [NumPorts-1:0]               s_axi_awvalid,
    output logic [NumPorts-1:0]               s_axi_awready,
    input  logic [NumPorts-1:0][  AxiIdW-1:0] s_axi_awid,
    input  logic [NumPorts-1:0][   AddrW-1:0] s_axi_awaddr,
    input  logic [NumPorts-1:0][ AxiLenW-1:0] s_axi_awlen,
    input  logic [NumPorts-1:0][         2:0] s_axi_awsize,
    input  logic [NumPorts-1:0][         1:0] s_axi_awburst,
    input  logic [NumPorts-1:0]               s_axi_awlock,
    input  logic [NumPorts-1:0][         3:0] s_axi_awcache,
    input  logic [NumPorts-1:0][         2:0] s_axi_awprot,
    input  logic [NumPorts-1:0][ AxiQosW-1:0] s_axi_awqos,

    // AXI4 write data
    input  logic [NumPorts-1:0]               s_axi_wvalid,
    output logic [NumPorts-1:0]               s_axi_wready,
    input  logic [NumPorts-1:0][AxiDataW-1:0] s_axi_wdata,
    input  logic [NumPorts-1:0][AxiStrbW-1:0] s_axi_wstrb,
    input  logic [NumPorts-1:0]               s_axi_wlast,

    // AXI4 write response
    output logic [NumPorts-1:0]             s_axi_bvalid,
    input  logic [NumPorts-1:0]             s_axi_bready,
    output logic [NumPorts-1:0][AxiIdW-1:0] s_axi_bid,
    output logic [NumPorts-1:0][       1:0] s_axi_bresp,

    // AXI4 read address
    input  logic [NumPorts-1:0]               s_axi_arvalid,
    output logic [NumPorts-1:0]               s_axi_arready,
    input  logic [NumPorts-1:0][  AxiIdW-1:0] s_axi_arid,
    input  logic [NumPorts-1:0][   AddrW-1:0] s_axi_araddr,
    input  logic [NumPorts-1:0][ AxiLenW-1:0] s_axi_arlen,
    input  logic [NumPorts-1:0][         2:0] s_axi_arsize,
    input  logic [NumPorts-1:0][         1:0] s_axi_arburst,
    input  logic [NumPorts-1:0]               s_axi_arlock,
    input  logic [NumPorts-1:0][         3:0] s_axi_arcache,
    input  logic [NumPorts-1:0][         2:0] s_axi_arprot,
    input  logic [NumPorts-1:0][ AxiQosW-1:0] s_axi_arqos,

    // AXI4 read data
    output logic [NumPorts-1:0]               s_axi_rvalid,
    input  logic [NumPorts-1:0]               s_axi_rready,
    output logic [NumPorts-1:0][  AxiIdW-1:0] s_axi_rid,
    output logic [NumPorts-1:0][AxiDataW-1:0] s_axi_rdata,
    output logic [NumPorts-1:0][         1:0] s_axi_rresp,
    output logic [NumPorts-1:0]               s_axi_rlast,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [  ApbAddrW-1:0] paddr,
    input  logic [  ApbDataW-1:0] pwdata,
    input  logic [ApbDataW/8-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [  ApbDataW-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // PHY command slots and data, per subchannel
    output cmb_slot_vec_t [NumSc-1:0]               phy_slot,
    output logic          [NumSc-1:0][PhyDataW-1:0] phy_wrdata,
    output logic          [NumSc-1:0]               phy_wrdata_valid,
    input  logic          [NumSc-1:0][PhyDataW-1:0] phy_rddata,
    input  logic          [NumSc-1:0]               phy_rddata_valid,

    output logic [Channels-1:0] dram_reset_n,
    output logic                irq
);

  logic                                            rst_sync_n;
  logic                                            por_sync_n;
  logic                                            ctrl_rst_n;
  cmb_cfg_t                                        regs_cfg;
  logic                                            cycle_parity_q;

  // Port side
  cmb_port_req_t    [  NumPorts-1:0][   NumSc-1:0] port_arb_rd_req;
  logic             [  NumPorts-1:0][   NumSc-1:0] port_arb_rd_valid;
  logic             [  NumPorts-1:0][   NumSc-1:0] arb_port_rd_ready;
  cmb_port_req_t    [  NumPorts-1:0][   NumSc-1:0] port_arb_wr_req;
  logic             [  NumPorts-1:0][   NumSc-1:0] port_arb_wr_valid;
  logic             [  NumPorts-1:0][   NumSc-1:0] arb_port_wr_ready;
  cmb_fetch_req_t   [  NumPorts-1:0][   NumSc-1:0] dp_port_fetch_req;
  cmb_fetch_data_t  [  NumPorts-1:0][Channels-1:0] port_dp_fetch_data;
  cmb_ret_t         [  NumPorts-1:0][   NumSc-1:0] dp_port_ret;
  logic             [  NumPorts-1:0]               port_idle;

  // Subchannel side, indexed by subchannel first
  cmb_port_req_t    [     NumSc-1:0][NumPorts-1:0] sc_rd_req;
  logic             [     NumSc-1:0][NumPorts-1:0] sc_rd_valid;
  logic             [     NumSc-1:0][NumPorts-1:0] sc_rd_ready;
  cmb_port_req_t    [     NumSc-1:0][NumPorts-1:0] sc_wr_req;
  logic             [     NumSc-1:0][NumPorts-1:0] sc_wr_valid;
  logic             [     NumSc-1:0][NumPorts-1:0] sc_wr_ready;
  cmb_fetch_req_t   [     NumSc-1:0][NumPorts-1:0] sc_fetch_req;
  cmb_ret_t         [     NumSc-1:0]               sc_ret;
  logic             [     NumSc-1:0][NumPorts-1:0] cap_arb_capped;
  logic             [     NumSc-1:0][NumPorts-1:0] arb_cap_turn;
  cmb_fetch_data_t  [     NumSc-1:0][NumPorts-1:0] sc_fetch_data;

  // Command list and status
  logic                                            regs_init_list_start;
  logic                                            regs_init_list_wr_en;
  logic                                            regs_init_list_rd_en;
  logic             [  ListIdxW-1:0]               regs_init_list_idx;
  logic                                            regs_init_list_word;
  logic             [  ApbDataW-1:0]               regs_init_list_wdata;
  logic             [  ApbDataW-1:0]               init_regs_list_rdata;
  logic                                            init_regs_busy;
  logic                                            init_regs_done;
  logic                                            init_regs_traffic_on;
  logic                                            init_sched_hold;
  cmb_slot_t        [     NumSc-1:0]               init_sched_cmd;
  logic             [     NumSc-1:0]               sched_init_cmd_done;
  cmb_err_event_t   [     NumSc-1:0]               dp_regs_err;
  logic             [     NumSc-1:0][RefDebtW-1:0] ref_regs_debt;
  logic             [     NumSc-1:0]               sched_idle;
  logic             [     NumSc-1:0]               sc_regs_timing_quiet;
  logic                                            init_ref_freeze;
  logic             [     NumSc-1:0]               ref_init_due;
  logic             [     NumSc-1:0]               ref_init_sr_ok;
  logic             [ LineAddrW-1:0]               scrub_regs_addr;
  logic             [ScrubPassW-1:0]               scrub_regs_pass;
  logic                                            idle;
  logic                                            port_init_idle;
  logic                                            sched_init_idle;
  logic                                            regs_init_sr_enter;
  logic                                            regs_init_sr_exit;
  logic                                            init_regs_refused;
  cmb_power_state_e                                init_regs_power;
  logic                                            init_regs_sr_pending;

  logic                                            init_scrub_pause;

  // Patrol scrub
  cmb_port_req_t    [     NumSc-1:0]               scrub_arb_req;
  logic             [     NumSc-1:0]               scrub_arb_valid;
  logic             [     NumSc-1:0]               arb_scrub_ready;

  cmb_scrub #(
      .NumSc(NumSc)
  ) u_scrub (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cfg             (regs_cfg),
      .init_scrub_pause(init_scrub_pause),
      .scrub_arb_req   (scrub_arb_req),
      .scrub_arb_valid (scrub_arb_valid),
      .arb_scrub_ready (arb_scrub_ready),
      .scrub_regs_addr (scrub_regs_addr),
      .scrub_regs_pass (scrub_regs_pass)
  );

  // The power-on reset resets the controller too. Only the power-on reset
  // clears the DRAM reset, so a controller reset leaves the DIMM running.
  assign ctrl_rst_n = rst_n && por_n;

  cmb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (ctrl_rst_n),
      .rst_sync_n(rst_sync_n)
  );

  cmb_reset_sync u_por_sync (
      .clk       (clk),
      .rst_n     (por_n),
      .rst_sync_n(por_sync_n)
  );

  // Cycle parity for the write fetch rule
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) cycle_parity_q <= 1'b0;
    else cycle_parity_q <= !cycle_parity_q;
  end

  // Ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [AxiAddrW-1:0] port_awaddr;
    logic [AxiAddrW-1:0] port_araddr;

    assign port_awaddr = AxiAddrW'(s_axi_awaddr[p]);
    assign port_araddr = AxiAddrW'(s_axi_araddr[p]);

    cmb_axi_port #(
        .PortIndex(p),
        .NumSc    (NumSc),
        .Channels (Channels)
    ) u_axi_port (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .cfg               (regs_cfg),
        .s_axi_awvalid     (s_axi_awvalid[p]),
        .s_axi_awready     (s_axi_awready[p]),
        .s_axi_awid        (s_axi_awid[p]),
        .s_axi_awaddr      (port_awaddr),
        .s_axi_awlen       (s_axi_awlen[p]),
        .s_axi_awsize      (s_axi_awsize[p]),
        .s_axi_awburst     (s_axi_awburst[p]),
        .s_axi_awlock      (s_axi_awlock[p]),
        .s_axi_awcache     (s_axi_awcache[p]),
        .s_axi_awprot      (s_axi_awprot[p]),
        .s_axi_awqos       (s_axi_awqos[p]),
        .s_axi_wvalid      (s_axi_wvalid[p]),
        .s_axi_wready      (s_axi_wready[p]),
        .s_axi_wdata       (s_axi_wdata[p]),
        .s_axi_wstrb       (s_axi_wstrb[p]),
        .s_axi_wlast       (s_axi_wlast[p]),
        .s_axi_bvalid      (s_axi_bvalid[p]),
        .s_axi_bready      (s_axi_bready[p]),
        .s_axi_bid         (s_axi_bid[p]),
        .s_axi_bresp       (s_axi_bresp[p]),
        .s_axi_arvalid     (s_axi_arvalid[p]),
        .s_axi_arready     (s_axi_arready[p]),
        .s_axi_arid        (s_axi_arid[p]),
        .s_axi_araddr      (port_araddr),
        .s_axi_arlen       (s_axi_arlen[p]),
        .s_axi_arsize      (s_axi_arsize[p]),
        .s_axi_arburst     (s_axi_arburst[p]),
        .s_axi_arlock      (s_axi_arlock[p]),
        .s_axi_arcache     (s_axi_arcache[p]),
        .s_axi_arprot      (s_axi_arprot[p]),
        .s_axi_arqos       (s_axi_arqos[p]),
        .s_axi_rvalid      (s_axi_rvalid[p]),
        .s_axi_rready      (s_axi_rready[p]),
        .s_axi_rid         (s_axi_rid[p]),
        .s_axi_rdata       (s_axi_rdata[p]),
        .s_axi_rresp       (s_axi_rresp[p]),
        .s_axi_rlast       (s_axi_rlast[p]),
        .port_arb_rd_req   (port_arb_rd_req[p]),
        .port_arb_rd_valid (port_arb_rd_valid[p]),
        .arb_port_rd_ready (arb_port_rd_ready[p]),
        .port_arb_wr_req   (port_arb_wr_req[p]),
        .port_arb_wr_valid (port_arb_wr_valid[p]),
        .arb_port_wr_ready (arb_port_wr_ready[p]),
        .dp_port_fetch_req (dp_port_fetch_req[p]),
        .port_dp_fetch_data(port_dp_fetch_data[p]),
        .dp_port_ret       (dp_port_ret[p]),
        .port_idle         (port_idle[p])
    );
  end

  // Port and subchannel cross connections
  for (genvar p = 0; p < NumPorts; p++) begin : g_cross_port
    for (genvar s = 0; s < NumSc; s++) begin : g_cross_sc
      assign sc_rd_req[s][p]         = port_arb_rd_req[p][s];
      assign sc_rd_valid[s][p]       = port_arb_rd_valid[p][s];
      assign arb_port_rd_ready[p][s] = sc_rd_ready[s][p];
      assign sc_wr_req[s][p]         = port_arb_wr_req[p][s];
      assign sc_wr_valid[s][p]       = port_arb_wr_valid[p][s];
      assign arb_port_wr_ready[p][s] = sc_wr_ready[s][p];
      assign dp_port_fetch_req[p][s] = sc_fetch_req[s][p];
      assign sc_fetch_data[s][p]     = port_dp_fetch_data[p][s/2];

      always_comb begin
        dp_port_ret[p][s]       = sc_ret[s];
        dp_port_ret[p][s].valid = sc_ret[s].valid && (sc_ret[s].port == PortW'(p));
      end
    end
  end

  // Bandwidth caps over every subchannel
  cmb_bw_cap #(
      .NumPorts(NumPorts),
      .NumSc   (NumSc)
  ) u_bw_cap (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cfg             (regs_cfg),
      .arb_cap_rd_grant(sc_rd_ready),
      .arb_cap_wr_grant(sc_wr_ready),
      .arb_cap_turn    (arb_cap_turn),
      .cap_arb_capped  (cap_arb_capped)
  );

  // Subchannels
  for (genvar s = 0; s < NumSc; s++) begin : g_sc
    cmb_subchannel #(
        .NumPorts  (NumPorts),
        .QueueDepth(QueueDepth),
        .Edge      (Edge),
        .ScIndex   (s)
    ) u_subchannel (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .cfg                  (regs_cfg),
        .cycle_parity         (cycle_parity_q),
        .port_arb_rd_req      (sc_rd_req[s]),
        .port_arb_rd_valid    (sc_rd_valid[s]),
        .arb_port_rd_ready    (sc_rd_ready[s]),
        .port_arb_wr_req      (sc_wr_req[s]),
        .port_arb_wr_valid    (sc_wr_valid[s]),
        .arb_port_wr_ready    (sc_wr_ready[s]),
        .cap_arb_capped       (cap_arb_capped[s]),
        .arb_cap_turn         (arb_cap_turn[s]),
        .dp_port_fetch_req    (sc_fetch_req[s]),
        .port_dp_fetch_data   (sc_fetch_data[s]),
        .dp_port_ret          (sc_ret[s]),
        .scrub_arb_req        (scrub_arb_req[s]),
        .scrub_arb_valid      (scrub_arb_valid[s]),
        .arb_scrub_ready      (arb_scrub_ready[s]),
        .init_sched_hold      (init_sched_hold),
        .init_ref_freeze      (init_ref_freeze),
        .init_ref_dram_reset_n(dram_reset_n[s/2]),
        .ref_init_due         (ref_init_due[s]),
        .ref_init_sr_ok       (ref_init_sr_ok[s]),
        .init_sched_cmd       (init_sched_cmd[s]),
        .sched_init_cmd_done  (sched_init_cmd_done[s]),
        .phy_slot             (phy_slot[s]),
        .phy_wrdata           (phy_wrdata[s]),
        .phy_wrdata_valid     (phy_wrdata_valid[s]),
        .phy_rddata           (phy_rddata[s]),
        .phy_rddata_valid     (phy_rddata_valid[s]),
        .dp_regs_err          (dp_regs_err[s]),
        .ref_regs_debt        (ref_regs_debt[s]),
        .sched_idle           (sched_idle[s]),
        .sc_regs_timing_quiet (sc_regs_timing_quiet[s])
    );
  end

  assign port_init_idle  = &port_idle;
  assign sched_init_idle = &sched_idle;
  assign idle            = port_init_idle && sched_init_idle;

  cmb_init_power #(
      .NumSc   (NumSc),
      .Channels(Channels)
  ) u_init_power (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .por_n               (por_sync_n),
      .cfg                 (regs_cfg),
      .regs_init_list_start(regs_init_list_start),
      .regs_init_list_wr_en(regs_init_list_wr_en),
      .regs_init_list_rd_en(regs_init_list_rd_en),
      .regs_init_list_idx  (regs_init_list_idx),
      .regs_init_list_word (regs_init_list_word),
      .regs_init_list_wdata(regs_init_list_wdata),
      .init_regs_list_rdata(init_regs_list_rdata),
      .init_regs_busy      (init_regs_busy),
      .init_regs_done      (init_regs_done),
      .init_regs_traffic_on(init_regs_traffic_on),
      .regs_init_sr_enter  (regs_init_sr_enter),
      .regs_init_sr_exit   (regs_init_sr_exit),
      .init_regs_refused   (init_regs_refused),
      .init_regs_power     (init_regs_power),
      .init_regs_sr_pending(init_regs_sr_pending),
      .port_init_idle      (port_init_idle),
      .sched_init_idle     (sched_init_idle),
      .init_sched_hold     (init_sched_hold),
      .init_sched_cmd      (init_sched_cmd),
      .sched_init_cmd_done (sched_init_cmd_done),
      .init_ref_freeze     (init_ref_freeze),
      .ref_init_due        (ref_init_due),
      .ref_init_sr_ok      (ref_init_sr_ok),
      .init_scrub_pause    (init_scrub_pause),
      .dram_reset_n        (dram_reset_n)
  );

  cmb_regs #(
      .Edge    (Edge),
      .NumPorts(NumPorts),
      .NumSc   (NumSc),
      .Channels(Channels)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .regs_cfg            (regs_cfg),
      .regs_init_list_start(regs_init_list_start),
      .regs_init_list_wr_en(regs_init_list_wr_en),
      .regs_init_list_rd_en(regs_init_list_rd_en),
      .regs_init_list_idx  (regs_init_list_idx),
      .regs_init_list_word (regs_init_list_word),
      .regs_init_list_wdata(regs_init_list_wdata),
      .init_regs_list_rdata(init_regs_list_rdata),
      .init_regs_busy      (init_regs_busy),
      .init_regs_done      (init_regs_done),
      .init_regs_traffic_on(init_regs_traffic_on),
      .dram_reset_n        (dram_reset_n),
      .regs_init_sr_enter  (regs_init_sr_enter),
      .regs_init_sr_exit   (regs_init_sr_exit),
      .init_regs_refused   (init_regs_refused),
      .init_regs_power     (init_regs_power),
      .init_regs_sr_pending(init_regs_sr_pending),
      .dp_regs_err         (dp_regs_err),
      .ref_regs_debt       (ref_regs_debt),
      .scrub_regs_addr     (scrub_regs_addr),
      .scrub_regs_pass     (scrub_regs_pass),
      .idle                (idle),
      .sc_regs_timing_quiet(sc_regs_timing_quiet),
      .irq                 (irq)
  );

endmodule
