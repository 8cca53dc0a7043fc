// Top-level testbench: controller, DIMM subchannels, masters, checks and the tests
`timescale 1ns / 1ps

module cmb_tb_top #(
    parameter bit          Edge     = 1'b0,
    parameter int unsigned Channels = 1
);
  import cmb_pkg::*;
  import cmb_tb_pkg::*;

  localparam int unsigned NumPorts = build_ports(Edge, Channels);
  localparam int unsigned NumSc = build_subchannels(Channels);
  localparam int unsigned AddrW = build_axi_addr_w(Channels);
  // Four masters at least, so every test compiles for every build
  localparam int unsigned NumMasters = (NumPorts > 4) ? NumPorts : 4;
  localparam string BuildName = (Channels > 1) ? "dual" : Edge ? "edge" : "server";

  logic clk = 1'b0;
  // Reset starts high for one picosecond so that its assertion at power-up is
  // an edge, which the block's asynchronous resets need in simulation.
  logic rst_n = 1'b1;
  initial #0.001 rst_n = 1'b0;

  // The power-on reset falls with rst_n at time zero and rises with the first
  // release of rst_n, so every later controller reset pulses rst_n alone.
  logic por_n = 1'b1;
  initial begin
    #0.001 por_n = 1'b0;
    @(posedge rst_n) por_n = 1'b1;
  end
  always #1.5 clk = ~clk;

  // Silicon resets on the level of the synchronized reset, but the simulator needs a falling
  // edge. A synchronizer whose random initial state is zero gives none, so we start both at ones
  // (a released variable keeps its forced value) and let the reset at 1 ps clear them.
`ifndef CMB_GATE_NETLIST
  initial begin
    force u_dut.u_reset_sync.sync_q = '1;
    force u_dut.u_por_sync.sync_q = '1;
    release u_dut.u_reset_sync.sync_q;
    release u_dut.u_por_sync.sync_q;
  end
`endif

  // DUT wiring
  logic          [NumPorts-1:0]               s_axi_awvalid;
  logic          [NumPorts-1:0]               s_axi_awready;
  logic          [NumPorts-1:0][  AxiIdW-1:0] s_axi_awid;
  logic          [NumPorts-1:0][   AddrW-1:0] s_axi_awaddr;
  logic          [NumPorts-1:0][ AxiLenW-1:0] s_axi_awlen;
  logic          [NumPorts-1:0][         2:0] s_axi_awsize;
  logic          [NumPorts-1:0][         1:0] s_axi_awburst;
  logic          [NumPorts-1:0]               s_axi_awlock;
  logic          [NumPorts-1:0][         3:0] s_axi_awcache;
  logic          [NumPorts-1:0][         2:0] s_axi_awprot;
  logic          [NumPorts-1:0][ AxiQosW-1:0] s_axi_awqos;
  logic          [NumPorts-1:0]               s_axi_wvalid;
  logic          [NumPorts-1:0]               s_axi_wready;
  logic          [NumPorts-1:0][AxiDataW-1:0] s_axi_wdata;
  logic          [NumPorts-1:0][AxiStrbW-1:0] s_axi_wstrb;
  logic          [NumPorts-1:0]               s_axi_wlast;
  logic          [NumPorts-1:0]               s_axi_bvalid;
  logic          [NumPorts-1:0]               s_axi_bready;
  logic          [NumPorts-1:0][  AxiIdW-1:0] s_axi_bid;
  logic          [NumPorts-1:0][         1:0] s_axi_bresp;
  logic          [NumPorts-1:0]               s_axi_arvalid;
  logic          [NumPorts-1:0]               s_axi_arready;
  logic          [NumPorts-1:0][  AxiIdW-1:0] s_axi_arid;
  logic          [NumPorts-1:0][   AddrW-1:0] s_axi_araddr;
  logic          [NumPorts-1:0][ AxiLenW-1:0] s_axi_arlen;
  logic          [NumPorts-1:0][         2:0] s_axi_arsize;
  logic          [NumPorts-1:0][         1:0] s_axi_arburst;
  logic          [NumPorts-1:0]               s_axi_arlock;
  logic          [NumPorts-1:0][         3:0] s_axi_arcache;
  logic          [NumPorts-1:0][         2:0] s_axi_arprot;
  logic          [NumPorts-1:0][ AxiQosW-1:0] s_axi_arqos;
  logic          [NumPorts-1:0]               s_axi_rvalid;
  logic          [NumPorts-1:0]               s_axi_rready;
  logic          [NumPorts-1:0][  AxiIdW-1:0] s_axi_rid;
  logic          [NumPorts-1:0][AxiDataW-1:0] s_axi_rdata;
  logic          [NumPorts-1:0][         1:0] s_axi_rresp;
  logic          [NumPorts-1:0]               s_axi_rlast;
  cmb_slot_vec_t [   NumSc-1:0]               phy_slot;
  logic          [   NumSc-1:0][PhyDataW-1:0] phy_wrdata;
  logic          [   NumSc-1:0]               phy_wrdata_valid;
  logic          [   NumSc-1:0][PhyDataW-1:0] phy_rddata;
  logic          [   NumSc-1:0]               phy_rddata_valid;
  logic          [Channels-1:0]               dram_reset_n;
  logic                                       controller_reset_n;
  logic                                       irq;

  cmb_apb_if u_apb (.clk(clk));

  // Environment handles, filled by the dispatch of the tests
  virtual cmb_axi_if vif[NumMasters];
  int unsigned vif_bound = 0;

  for (genvar p = 0; p < NumMasters; p++) begin : gen_port
    cmb_axi_if u_axi (.clk(clk));

    initial begin
      vif[p] = u_axi;
      vif_bound++;
    end

    if (p < NumPorts) begin : gen_wire
      assign s_axi_awvalid[p] = u_axi.awvalid;
      assign s_axi_awid[p] = u_axi.awid;
      assign s_axi_awaddr[p] = u_axi.awaddr[AddrW-1:0];
      assign s_axi_awlen[p] = u_axi.awlen;
      assign s_axi_awsize[p] = u_axi.awsize;
      assign s_axi_awburst[p] = u_axi.awburst;
      assign s_axi_awlock[p] = u_axi.awlock;
      assign s_axi_awcache[p] = u_axi.awcache;
      assign s_axi_awprot[p] = u_axi.awprot;
      assign s_axi_awqos[p] = u_axi.awqos;
      assign u_axi.awready = s_axi_awready[p];
      assign s_axi_wvalid[p] = u_axi.wvalid;
      assign s_axi_wdata[p] = u_axi.wdata;
      assign s_axi_wstrb[p] = u_axi.wstrb;
      assign s_axi_wlast[p] = u_axi.wlast;
      assign u_axi.wready = s_axi_wready[p];
      assign u_axi.bvalid = s_axi_bvalid[p];
      assign u_axi.bid = s_axi_bid[p];
      assign u_axi.bresp = s_axi_bresp[p];
      assign s_axi_bready[p] = u_axi.bready;
      assign s_axi_arvalid[p] = u_axi.arvalid;
      assign s_axi_arid[p] = u_axi.arid;
      assign s_axi_araddr[p] = u_axi.araddr[AddrW-1:0];
      assign s_axi_arlen[p] = u_axi.arlen;
      assign s_axi_arsize[p] = u_axi.arsize;
      assign s_axi_arburst[p] = u_axi.arburst;
      assign s_axi_arlock[p] = u_axi.arlock;
      assign s_axi_arcache[p] = u_axi.arcache;
      assign s_axi_arprot[p] = u_axi.arprot;
      assign s_axi_arqos[p] = u_axi.arqos;
      assign u_axi.arready = s_axi_arready[p];
      assign u_axi.rvalid = s_axi_rvalid[p];
      assign u_axi.rid = s_axi_rid[p];
      assign u_axi.rdata = s_axi_rdata[p];
      assign u_axi.rresp = s_axi_rresp[p];
      assign u_axi.rlast = s_axi_rlast[p];
      assign s_axi_rready[p] = u_axi.rready;
    end else begin : gen_unused
      assign u_axi.awready = 1'b0;
      assign u_axi.wready = 1'b0;
      assign u_axi.bvalid = 1'b0;
      assign u_axi.bid = '0;
      assign u_axi.bresp = '0;
      assign u_axi.arready = 1'b0;
      assign u_axi.rvalid = 1'b0;
      assign u_axi.rid = '0;
      assign u_axi.rdata = '0;
      assign u_axi.rresp = '0;
      assign u_axi.rlast = 1'b0;
    end
  end

  cmb_ddrc #(
      .Edge    (Edge),
      .Channels(Channels)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_n           (por_n),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awlock    (s_axi_awlock),
      .s_axi_awcache   (s_axi_awcache),
      .s_axi_awprot    (s_axi_awprot),
      .s_axi_awqos     (s_axi_awqos),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arlock    (s_axi_arlock),
      .s_axi_arcache   (s_axi_arcache),
      .s_axi_arprot    (s_axi_arprot),
      .s_axi_arqos     (s_axi_arqos),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .psel            (u_apb.psel),
      .penable         (u_apb.penable),
      .pwrite          (u_apb.pwrite),
      .paddr           (u_apb.paddr),
      .pwdata          (u_apb.pwdata),
      .pstrb           (u_apb.pstrb),
      .pprot           (u_apb.pprot),
      .prdata          (u_apb.prdata),
      .pready          (u_apb.pready),
      .pslverr         (u_apb.pslverr),
      .phy_slot        (phy_slot),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_valid(phy_wrdata_valid),
      .phy_rddata      (phy_rddata),
      .phy_rddata_valid(phy_rddata_valid),
      .dram_reset_n    (dram_reset_n),
      .irq             (irq)
  );

  // The DIMM models get dram_reset_n unchanged, subchannel s from the pin of channel s / 2.
  // They see the controller's own reset only to excuse a write word that the reset cut off.
  assign controller_reset_n = rst_n && por_n;

  // Every build has four models, so every test compiles for every build. The models past the
  // build's subchannels see no command and are left out of every check.
  cmb_slot_vec_t [MaxSc-1:0]               dimm_slot;
  logic          [MaxSc-1:0][PhyDataW-1:0] dimm_wrdata;
  logic          [MaxSc-1:0]               dimm_wrdata_valid;
  logic          [MaxSc-1:0][PhyDataW-1:0] dimm_rddata;
  logic          [MaxSc-1:0]               dimm_rddata_valid;
  logic          [MaxSc-1:0]               dimm_reset_n;

  for (genvar s = 0; s < MaxSc; s++) begin : gen_dimm_wire
    if (s < NumSc) begin : gen_used
      assign dimm_slot[s] = phy_slot[s];
      assign dimm_wrdata[s] = phy_wrdata[s];
      assign dimm_wrdata_valid[s] = phy_wrdata_valid[s];
      assign dimm_reset_n[s] = dram_reset_n[s/2];
      assign phy_rddata[s] = dimm_rddata[s];
      assign phy_rddata_valid[s] = dimm_rddata_valid[s];
    end else begin : gen_idle
      assign dimm_slot[s] = '0;
      assign dimm_wrdata[s] = '0;
      assign dimm_wrdata_valid[s] = 1'b0;
      assign dimm_reset_n[s] = 1'b1;
    end
  end

  cmb_dimm_model #(
      .Edge   (Edge),
      .ScIndex(0)
  ) u_dimm0 (
      .clk             (clk),
      .dram_reset_n    (dimm_reset_n[0]),
      .ctrl_reset_n    (controller_reset_n),
      .phy_slot        (dimm_slot[0]),
      .phy_wrdata      (dimm_wrdata[0]),
      .phy_wrdata_valid(dimm_wrdata_valid[0]),
      .phy_rddata      (dimm_rddata[0]),
      .phy_rddata_valid(dimm_rddata_valid[0])
  );

  cmb_dimm_model #(
      .Edge   (Edge),
      .ScIndex(1)
  ) u_dimm1 (
      .clk             (clk),
      .dram_reset_n    (dimm_reset_n[1]),
      .ctrl_reset_n    (controller_reset_n),
      .phy_slot        (dimm_slot[1]),
      .phy_wrdata      (dimm_wrdata[1]),
      .phy_wrdata_valid(dimm_wrdata_valid[1]),
      .phy_rddata      (dimm_rddata[1]),
      .phy_rddata_valid(dimm_rddata_valid[1])
  );

  cmb_dimm_model #(
      .Edge   (Edge),
      .ScIndex(2)
  ) u_dimm2 (
      .clk             (clk),
      .dram_reset_n    (dimm_reset_n[2]),
      .ctrl_reset_n    (controller_reset_n),
      .phy_slot        (dimm_slot[2]),
      .phy_wrdata      (dimm_wrdata[2]),
      .phy_wrdata_valid(dimm_wrdata_valid[2]),
      .phy_rddata      (dimm_rddata[2]),
      .phy_rddata_valid(dimm_rddata_valid[2])
  );

  cmb_dimm_model #(
      .Edge   (Edge),
      .ScIndex(3)
  ) u_dimm3 (
      .clk             (clk),
      .dram_reset_n    (dimm_reset_n[3]),
      .ctrl_reset_n    (controller_reset_n),
      .phy_slot        (dimm_slot[3]),
      .phy_wrdata      (dimm_wrdata[3]),
      .phy_wrdata_valid(dimm_wrdata_valid[3]),
      .phy_rddata      (dimm_rddata[3]),
      .phy_rddata_valid(dimm_rddata_valid[3])
  );

  // Environment
  cmb_tb_cfg     cfg;
  cmb_scoreboard sb;
  cmb_apb_driver apb;
  cmb_axi_master master[NumMasters];
  string         test_name;
  int unsigned   seed;
  longint        cycle = 0;
  longint        cycle_budget = 100_000;
  int unsigned   test_errors = 0;
  bit            env_ready = 1'b0;
  int unsigned   progress = 0;

  function void check(bit condition, string msg);
    if (!condition) begin
      test_errors++;
      $display("[%0t] CHECK FAILED: %s", $time, msg);
    end
  endfunction

  `include "cmb_tb_dimm_access.svh"

  // PHY monitor: open rows, commands by line, data-bus use
  logic   [RowW-1:0] mon_row     [NumSc][NumBanks];
  longint            mon_act_time[NumSc][NumBanks];
  longint            mon_rd_time [longint unsigned];
  longint            mon_wr_time [longint unsigned];
  bit                mon_touched [longint unsigned];
  bit                mon_addr_check = 1'b1;
  longint            mon_cas_count = 0;
  longint            mon_rd_count = 0;
  longint            mon_both_rdata = 0;
  longint            mon_scrub_wr_count = 0;
  int unsigned       mon_errors = 0;

  function void mon_error(string msg);
    mon_errors++;
    if (mon_errors <= 20) $display("[%0t] PHY MONITOR ERROR: %s", $time, msg);
  endfunction

  // Everything the testbench drives changes at the falling edge, and the port signals are
  // sampled just after it, so the design's rising edge sees exactly the sampled values.
  always @(negedge clk) begin
    cycle++;
    tb_now = cycle;
    for (int s = 0; s < NumSc; s++) begin
      for (int k = 0; k < SlotsPerCycle; k++) begin
        cmb_slot_t slot;
        slot = phy_slot[s][k];
        if (slot.valid !== 1'b1) continue;
        if (!rst_n) begin
          mon_error($sformatf("sc%0d slot %0d valid during reset", s, k));
          continue;
        end
        case (slot.cmd)
          CMD_ACT: begin
            mon_row[s][{slot.bg, slot.ba}] = slot.addr;
            mon_act_time[s][{slot.bg, slot.ba}] = cycle;
          end
          CMD_RD, CMD_WR: begin
            longint unsigned key;
            key = cmb_tb_cfg::dram_key(s, slot.bg, slot.ba, mon_row[s][{slot.bg, slot.ba}],
                                       slot.addr[10:4]);
            mon_cas_count++;
            if (mon_addr_check && !mon_touched.exists(key)) begin
              // With patrol scrub on, a line no AXI burst addressed is read by the scrub, and
              // written only as a scrub: after a RD of the line with no WR since, storing the
              // corrected data of that RD, which the DIMM model checks when the word arrives.
              if (apb != null && apb.scrub_seen) begin
                if (slot.cmd == CMD_WR) begin
                  if (!mon_rd_time.exists(key)
                      || (mon_wr_time.exists(key) && mon_wr_time[key] >= mon_rd_time[key]))
                    mon_error($sformatf(
                        "sc%0d scrub WR to bg%0d ba%0d row 0x%0h col %0d with no RD of the line since its last WR",
                        s, slot.bg, slot.ba, mon_row[s][{slot.bg, slot.ba}], slot.addr[10:4]));
                  dimm_expect_scrub_write(s, 32'(slot.bg), 32'(slot.ba),
                                          32'(mon_row[s][{slot.bg, slot.ba}]),
                                          32'(slot.addr[10:4]));
                  mon_scrub_wr_count++;
                end
              end else
                mon_error($sformatf(
                    "sc%0d %s to bg%0d ba%0d row 0x%0h col %0d, which no AXI line maps to", s,
                    slot.cmd == CMD_RD ? "RD" : "WR", slot.bg, slot.ba,
                    mon_row[s][{slot.bg, slot.ba}], slot.addr[10:4]));
            end
            if (slot.cmd == CMD_RD) begin
              mon_rd_count++;
              mon_rd_time[key] = cycle;
            end else mon_wr_time[key] = cycle;
          end
          CMD_PRE, CMD_PREA, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, CMD_SRE, CMD_SRX, CMD_PDE,
              CMD_PDX: ;
          default:
          if (apb == null || !apb.list_running)
            mon_error($sformatf("sc%0d command %0d outside a command list", s, slot.cmd));
        endcase
      end
    end
    if (phy_rddata_valid[0] === 1'b1 && phy_rddata_valid[1] === 1'b1) mon_both_rdata++;

    if (env_ready) begin
      for (int p = 0; p < int'(NumPorts); p++) master[p].step(cycle, !rst_n);
      if (cycle % 32 == 0) sb.housekeeping(cycle);
    end

    if (progress != 0 && cycle % progress == 0) $display("[%0t] cycle %0d", $time, cycle);
    if (cycle > cycle_budget) begin
      $display("[%0t] WATCHDOG: test %s passed its budget of %0d cycles", $time, test_name,
               cycle_budget);
      $display("TEST FAILED %s", test_name);
      $fatal(1, "watchdog");
    end

    #0.1;
    if (env_ready)
      for (int p = 0; p < int'(NumPorts); p++) begin
        master[p].sample();
        if (!rst_n || !apb.traffic_may_start)
          if (master[p].s_awready || master[p].s_wready || master[p].s_arready)
            mon_error($sformatf("p%0d ready before traffic was enabled", p));
      end
  end

  // Lines the AXI side has addressed, for the PHY address check
  function void touch_lines(cmb_axi_burst b);
    foreach (b.piece_line[k]) if (b.piece_line[k] < cfg.capacity) mon_touched[cfg.line_key(b.piece_line[k])] = 1'b1;
  endfunction

  `include "cmb_top_tests.svh"

endmodule
