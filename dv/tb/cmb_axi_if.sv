// One AXI4 port as seen by the testbench master
interface cmb_axi_if (
    input logic clk
);
  import cmb_pkg::*;

  logic                awvalid;
  logic                awready;
  logic [  AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [ AxiLenW-1:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic [ AxiQosW-1:0] awqos;

  logic                wvalid;
  logic                wready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic                wlast;

  logic                bvalid;
  logic                bready;
  logic [  AxiIdW-1:0] bid;
  logic [         1:0] bresp;

  logic                arvalid;
  logic                arready;
  logic [  AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [ AxiLenW-1:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic [ AxiQosW-1:0] arqos;

  logic                rvalid;
  logic                rready;
  logic [  AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
endinterface
