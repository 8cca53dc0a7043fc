// Synthesized netlist from X: control outputs must be known once reset is released
`timescale 1ns / 1ps
module cmb_gate_xcheck_tb;
  import cmb_pkg::*;

  // The netlist's top has no parameters, so these must match the build it was synthesized from
  parameter bit Edge = 1'b0;
  parameter int unsigned Channels = 1;
  parameter int unsigned ResetCycles = 16;
  parameter int unsigned IdleCycles = 200;

  localparam int unsigned NumPorts = build_ports(Edge, Channels);
  localparam int unsigned NumSc = build_subchannels(Channels);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_n = 1'b0;

  // Outputs under check
  logic [NumPorts-1:0] s_axi_awready;
  logic [NumPorts-1:0] s_axi_wready;
  logic [NumPorts-1:0] s_axi_bvalid;
  logic [NumPorts-1:0] s_axi_arready;
  logic [NumPorts-1:0] s_axi_rvalid;
  logic pready;
  logic pslverr;
  cmb_slot_vec_t [NumSc-1:0] phy_slot;
  logic [NumSc-1:0] phy_wrdata_valid;
  logic [Channels-1:0] dram_reset_n;
  logic irq;

  // Outputs left unchecked
  logic [NumPorts-1:0][AxiIdW-1:0] s_axi_bid;
  logic [NumPorts-1:0][1:0] s_axi_bresp;
  logic [NumPorts-1:0][AxiIdW-1:0] s_axi_rid;
  logic [NumPorts-1:0][AxiDataW-1:0] s_axi_rdata;
  logic [NumPorts-1:0][1:0] s_axi_rresp;
  logic [NumPorts-1:0] s_axi_rlast;
  logic [ApbDataW-1:0] prdata;
  logic [NumSc-1:0][PhyDataW-1:0] phy_wrdata;

  always #1.5 clk = ~clk;

  cmb_ddrc u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_n           (por_n),
      .s_axi_awvalid   ('0),
      .s_axi_awready   (s_axi_awready),
      .s_axi_awid      ('0),
      .s_axi_awaddr    ('0),
      .s_axi_awlen     ('0),
      .s_axi_awsize    ('0),
      .s_axi_awburst   ('0),
      .s_axi_awlock    ('0),
      .s_axi_awcache   ('0),
      .s_axi_awprot    ('0),
      .s_axi_awqos     ('0),
      .s_axi_wvalid    ('0),
      .s_axi_wready    (s_axi_wready),
      .s_axi_wdata     ('0),
      .s_axi_wstrb     ('0),
      .s_axi_wlast     ('0),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    ('1),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_arvalid   ('0),
      .s_axi_arready   (s_axi_arready),
      .s_axi_arid      ('0),
      .s_axi_araddr    ('0),
      .s_axi_arlen     ('0),
      .s_axi_arsize    ('0),
      .s_axi_arburst   ('0),
      .s_axi_arlock    ('0),
      .s_axi_arcache   ('0),
      .s_axi_arprot    ('0),
      .s_axi_arqos     ('0),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    ('1),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .psel            (1'b0),
      .penable         (1'b0),
      .pwrite          (1'b0),
      .paddr           ('0),
      .pwdata          ('0),
      .pstrb           ('0),
      .pprot           ('0),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .phy_slot        (phy_slot),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_valid(phy_wrdata_valid),
      .phy_rddata      ('0),
      .phy_rddata_valid('0),
      .dram_reset_n    (dram_reset_n),
      .irq             (irq)
  );

  // First unknown control output, or an empty string. The XOR reduction gives x
  // on any x or z bit, which Icarus's $isunknown did not report reliably here.
  function automatic string unknown_control();
    string name;
    for (int p = 0; p < NumPorts; p++) begin
      if ((^{s_axi_awready[p], s_axi_wready[p], s_axi_bvalid[p],
             s_axi_arready[p], s_axi_rvalid[p]}) === 1'bx) begin
        $sformat(name, "AXI port %0d handshake (aw %b w %b b %b ar %b r %b)", p,
                 s_axi_awready[p], s_axi_wready[p], s_axi_bvalid[p], s_axi_arready[p],
                 s_axi_rvalid[p]);
        return name;
      end
    end
    if ((^{pready, pslverr}) === 1'bx) begin
      $sformat(name, "APB pready %b pslverr %b", pready, pslverr);
      return name;
    end
    for (int sc = 0; sc < NumSc; sc++) begin
      for (int s = 0; s < SlotsPerCycle; s++) begin
        if ((^phy_slot[sc][s].valid) === 1'bx) begin
          $sformat(name, "phy_slot[%0d][%0d].valid %b", sc, s, phy_slot[sc][s].valid);
          return name;
        end
      end
      if ((^phy_wrdata_valid[sc]) === 1'bx) begin
        $sformat(name, "phy_wrdata_valid[%0d] %b", sc, phy_wrdata_valid[sc]);
        return name;
      end
    end
    if ((^{dram_reset_n, irq}) === 1'bx) begin
      $sformat(name, "dram_reset_n %b irq %b", dram_reset_n, irq);
      return name;
    end
    return "";
  endfunction

  initial begin
    string name;

    // Reset from X
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;

    // Idle after release, sampled every cycle
    for (int cycle = 0; cycle < IdleCycles; cycle++) begin
      @(negedge clk);
      name = unknown_control();
      if (name != "") begin
        $fatal(1, "XCHECK FAILED cycle %0d after reset: %s", cycle, name);
      end
    end
    $display("XCHECK PASSED %0d cycles after reset", IdleCycles);
    $finish;
  end

endmodule
