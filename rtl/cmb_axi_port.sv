// AXI4 slave port. AR and AW are taken independently, split into 64-byte
// line requests and queued per subchannel. The read side keeps same-ID order
// through its return slots and return banks, and the write side gathers W
// beats into whole lines in the write buffer until a subchannel fetches them.
module cmb_axi_port
  import cmb_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumSc     = 2,
    parameter int unsigned Channels  = 1
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,

    // AXI write address
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [  AxiIdW-1:0] s_axi_awid,
    input  logic [AxiAddrW-1:0] s_axi_awaddr,
    input  logic [ AxiLenW-1:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    // Exclusive access is served as a normal access, and cache and protection
    // attributes do not change how a line is stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                s_axi_awlock,
    input  logic [         3:0] s_axi_awcache,
    input  logic [         2:0] s_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ AxiQosW-1:0] s_axi_awqos,

    // AXI write data
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    input  logic [AxiDataW-1:0] s_axi_wdata,
    input  logic [AxiStrbW-1:0] s_axi_wstrb,
    // Run lengths come from AW, so WLAST adds nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI write response
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [AxiIdW-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,

    // AXI read address
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    input  logic [  AxiIdW-1:0] s_axi_arid,
    input  logic [AxiAddrW-1:0] s_axi_araddr,
    input  logic [ AxiLenW-1:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                s_axi_arlock,
    input  logic [         3:0] s_axi_arcache,
    input  logic [         2:0] s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ AxiQosW-1:0] s_axi_arqos,

    // AXI read data
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,
    output logic [  AxiIdW-1:0] s_axi_rid,
    output logic [AxiDataW-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,

    // Line requests, one FIFO head per subchannel and direction
    output cmb_port_req_t [NumSc-1:0] port_arb_rd_req,
    output logic          [NumSc-1:0] port_arb_rd_valid,
    input  logic          [NumSc-1:0] arb_port_rd_ready,
    output cmb_port_req_t [NumSc-1:0] port_arb_wr_req,
    output logic          [NumSc-1:0] port_arb_wr_valid,
    input  logic          [NumSc-1:0] arb_port_wr_ready,

    // Write data fetch, data valid the cycle after the request
    input  cmb_fetch_req_t  [NumSc-1:0] dp_port_fetch_req,
    output cmb_fetch_data_t [Channels-1:0] port_dp_fetch_data,

    // Read lines returned by each subchannel
    input cmb_ret_t [NumSc-1:0] dp_port_ret,

    output logic port_idle
);

  logic [LineAddrW-1:0] sc_mask;
  logic                 traffic_ready;
  logic                 rd_idle;
  logic                 wr_idle;

  cmb_sc_mask u_sc_mask (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_idle    (port_idle),
      .cfg          (cfg),
      .sc_mask      (sc_mask),
      .traffic_ready(traffic_ready)
  );

  cmb_axi_port_rd #(
      .PortIndex(PortIndex),
      .NumSc    (NumSc)
  ) u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .sc_mask          (sc_mask),
      .traffic_ready    (traffic_ready),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arqos      (s_axi_arqos),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .port_arb_rd_req  (port_arb_rd_req),
      .port_arb_rd_valid(port_arb_rd_valid),
      .arb_port_rd_ready(arb_port_rd_ready),
      .dp_port_ret      (dp_port_ret),
      .rd_idle          (rd_idle)
  );

  cmb_axi_port_wr #(
      .PortIndex(PortIndex),
      .NumSc    (NumSc)
  ) u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .sc_mask           (sc_mask),
      .traffic_ready     (traffic_ready),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awqos       (s_axi_awqos),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .port_arb_wr_req   (port_arb_wr_req),
      .port_arb_wr_valid (port_arb_wr_valid),
      .arb_port_wr_ready (arb_port_wr_ready),
      .dp_port_fetch_req (dp_port_fetch_req),
      .port_dp_fetch_data(port_dp_fetch_data[0]),
      .wr_idle           (wr_idle)
  );

  assign port_idle = rd_idle && wr_idle;

endmodule
