// Register block and command list sequencer, driven by the C test program.
// With CMB_REGS_TOP defined the whole controller is the device under test.
module regs_tb
  import cmb_pkg::*;
#(
    parameter bit          Edge     = 1'b0,
    parameter int unsigned Channels = 1
);

  localparam int unsigned NumPorts = build_ports(Edge, Channels);
  localparam int unsigned NumSc = build_subchannels(Channels);
  localparam int unsigned MaxCycles = 200000;

  // Operations and observations, matched by regs_fw.c
  localparam int OpWrite = 1;
  localparam int OpRead = 2;
  localparam int OpPoll = 3;
  localparam int OpEvent = 4;
  localparam int OpObserve = 5;
  localparam int OpReset = 6;
  localparam int OpIdle = 7;
  localparam int OpDrive = 8;

  localparam int ObsResetRise = 0;
  localparam int ObsResetFall = 1;
  localparam int ObsResetRise1 = 2;
  localparam int ObsResetFall1 = 3;
  localparam int ObsCmdOutsideHold = 4;
  localparam int ObsHoldCycles = 5;
  localparam int ObsFreeze = 6;
  localparam int ObsIrq = 7;
  localparam int ObsHold = 10;
  localparam int ObsScrubPause = 11;
  localparam int ObsCmdFields = 16;
  localparam int ObsCmdAddr = 48;
  localparam int ObsCfg = 80;
  localparam int ObsCmdCount = 200;
  localparam int ObsLastCmd = 210;
  localparam int ObsPrevCmd = 220;
  localparam int ObsTim = 240;

  localparam int unsigned CmdLog = 8;

  import "DPI-C" function void fw_init(
    input int edge_build,
    input int channels,
    input int whole_top
  );
  import "DPI-C" function int fw_next(
    output int kind,
    output int addr,
    output int data,
    output int strb,
    output int arg,
    output int expected,
    output int mask
  );
  import "DPI-C" function void fw_result(
    input int rdata,
    input int slverr,
    input int waits
  );
  import "DPI-C" function int fw_report();

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // APB
  logic                           psel = 1'b0;
  logic                           penable = 1'b0;
  logic                           pwrite = 1'b0;
  logic          [  ApbAddrW-1:0] paddr = '0;
  logic          [  ApbDataW-1:0] pwdata = '0;
  logic          [ApbDataW/8-1:0] pstrb = '0;
  logic          [           2:0] pprot = '0;
  logic          [  ApbDataW-1:0] prdata;
  logic                           pready;
  logic                           pslverr;

  // Observed inside the block
  logic                           init_sched_hold;
  logic                           init_ref_freeze;
  logic                           init_scrub_pause;
  cmb_cfg_t                       regs_cfg;
  logic          [  Channels-1:0] dram_reset_n;
  logic                           irq;
  logic                           rst_sync_n;
  cmb_slot_vec_t [     NumSc-1:0] phy_slot;

`ifdef CMB_REGS_TOP
  localparam int WholeTop = 1;

  // Whole controller with idle AXI ports and PHY
  logic [NumSc-1:0][PhyDataW-1:0] phy_wrdata;
  logic [NumSc-1:0]               phy_wrdata_valid;

  cmb_ddrc #(
      .Edge    (Edge),
      .Channels(Channels)
  ) u_ddrc (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_n           (rst_n),
      .s_axi_awvalid   ('0),
      .s_axi_awready   (),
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
      .s_axi_wready    (),
      .s_axi_wdata     ('0),
      .s_axi_wstrb     ('0),
      .s_axi_wlast     ('0),
      .s_axi_bvalid    (),
      .s_axi_bready    ('1),
      .s_axi_bid       (),
      .s_axi_bresp     (),
      .s_axi_arvalid   ('0),
      .s_axi_arready   (),
      .s_axi_arid      ('0),
      .s_axi_araddr    ('0),
      .s_axi_arlen     ('0),
      .s_axi_arsize    ('0),
      .s_axi_arburst   ('0),
      .s_axi_arlock    ('0),
      .s_axi_arcache   ('0),
      .s_axi_arprot    ('0),
      .s_axi_arqos     ('0),
      .s_axi_rvalid    (),
      .s_axi_rready    ('1),
      .s_axi_rid       (),
      .s_axi_rdata     (),
      .s_axi_rresp     (),
      .s_axi_rlast     (),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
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

  assign init_sched_hold  = u_ddrc.init_sched_hold;
  assign init_ref_freeze  = u_ddrc.init_ref_freeze;
  assign init_scrub_pause = u_ddrc.init_scrub_pause;
  assign regs_cfg         = u_ddrc.regs_cfg;
  assign rst_sync_n       = u_ddrc.rst_sync_n;

  // The whole top has no stand-ins to drive
  task automatic drive(input int which, input int value);
    if (which >= 0) $display("FAIL drive %0d=%0d has no stand-in in the whole top", which, value);
  endtask

  // Error events stand in for the data paths' own
  task automatic drive_events(input cmb_err_event_t [NumSc-1:0] events);
    force u_ddrc.dp_regs_err = events;
    @(posedge clk);
    #1;
    release u_ddrc.dp_regs_err;
  endtask
`else
  localparam int WholeTop = 0;

  // Register block and sequencer alone, with stand-ins for the subchannels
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
  cmb_slot_t        [     NumSc-1:0]               init_sched_cmd;
  logic             [     NumSc-1:0]               sched_init_cmd_done;
  cmb_err_event_t   [     NumSc-1:0]               dp_regs_err = '0;
  logic                                            regs_init_sr_enter;
  logic                                            regs_init_sr_exit;
  logic                                            init_regs_refused;
  cmb_power_state_e                                init_regs_power;
  logic                                            init_regs_sr_pending;

  // Levels the program drives in place of the ports, schedulers, refresh
  // managers and scrubbers
  logic             [     NumSc-1:0][RefDebtW-1:0] ref_regs_debt = debt_at_start();
  logic                                            port_init_idle = 1'b1;
  logic                                            sched_init_idle = 1'b1;
  logic             [     NumSc-1:0]               ref_init_due = '0;
  logic             [     NumSc-1:0]               ref_init_sr_ok = '1;
  logic             [ LineAddrW-1:0]               scrub_regs_addr = '0;
  logic             [ScrubPassW-1:0]               scrub_regs_pass = '0;
  logic             [     NumSc-1:0]               sc_regs_timing_quiet = '1;

  assign rst_sync_n = rst_n;

  // Debts 3, 5, 1 and 4 for subchannels 0 to 3, as regs_fw.c expects
  function automatic logic [NumSc-1:0][RefDebtW-1:0] debt_at_start();
    logic [3:0][RefDebtW-1:0] all = {RefDebtW'(4), RefDebtW'(1), RefDebtW'(5), RefDebtW'(3)};
    return all[NumSc-1:0];
  endfunction

  task automatic drive(input int which, input int value);
    unique case (which)
      0: port_init_idle = value[0];
      1: sched_init_idle = value[0];
      2: ref_init_due = value[NumSc-1:0];
      3: ref_init_sr_ok = value[NumSc-1:0];
      4: ref_regs_debt[0] = value[RefDebtW-1:0];
      5: ref_regs_debt[1] = value[RefDebtW-1:0];
      6: scrub_regs_addr = value[LineAddrW-1:0];
      7: scrub_regs_pass = value[ScrubPassW-1:0];
      8: sc_regs_timing_quiet = value[NumSc-1:0];
      9, 10: begin
        for (int s = 2; s < NumSc; s++) begin
          if (which == 7 + s) ref_regs_debt[s] = value[RefDebtW-1:0];
        end
      end
      default: $display("FAIL drive of unknown stand-in %0d", which);
    endcase
  endtask

  task automatic drive_events(input cmb_err_event_t [NumSc-1:0] events);
    dp_regs_err = events;
    @(posedge clk);
    #1;
    dp_regs_err = '0;
  endtask

  cmb_regs #(
      .Edge    (Edge),
      .NumPorts(NumPorts),
      .NumSc   (NumSc),
      .Channels(Channels)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .idle                (port_init_idle && sched_init_idle),
      .sc_regs_timing_quiet(sc_regs_timing_quiet),
      .irq                 (irq)
  );

  cmb_init_power #(
      .NumSc   (NumSc),
      .Channels(Channels)
  ) u_init_power (
      .clk                 (clk),
      .rst_n               (rst_n),
      .por_n               (rst_n),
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

  // Scheduler stand-in: places each list command a few cycles after it shows
  // up, pulses done once, and puts it on a slot output for the monitor. Both
  // channels take the same time, so the power tests keep their waits.
  for (genvar s = 0; s < NumSc; s++) begin : g_sched
    logic       placed;
    logic [2:0] delay;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        placed                 <= 1'b0;
        delay                  <= 3'(s % 2 + 2);
        sched_init_cmd_done[s] <= 1'b0;
        phy_slot[s]            <= '0;
      end else begin
        sched_init_cmd_done[s] <= 1'b0;
        phy_slot[s]            <= '0;
        if (!init_sched_cmd[s].valid) begin
          placed <= 1'b0;
          delay  <= 3'(s % 2 + 2);
        end else if (!placed) begin
          if (delay == 0) begin
            placed                 <= 1'b1;
            sched_init_cmd_done[s] <= 1'b1;
            phy_slot[s][s+1]       <= init_sched_cmd[s];
          end else begin
            delay <= delay - 1'b1;
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Slot and DRAM reset monitors
  // ---------------------------------------------------------------------------

  int unsigned cmd_count[NumSc] = '{default: 0};
  int unsigned cmd_fields[NumSc][CmdLog] = '{default: '{default: 0}};
  int unsigned cmd_addr[NumSc][CmdLog] = '{default: '{default: 0}};
  int unsigned cmd_outside_hold = 0;
  int unsigned last_cmd[NumSc] = '{default: 0};
  int unsigned prev_cmd[NumSc] = '{default: 0};
  int unsigned hold_cycles = 0;
  int unsigned reset_rise[Channels] = '{default: 0};
  int unsigned reset_fall[Channels] = '{default: 0};
  logic [Channels-1:0] dram_reset_n_prev = '0;
  logic hold_prev = 1'b0;

  // A slot is on the output one cycle after its pick, so the hold of the
  // previous cycle counts too. Only slots under the hold are list commands,
  // because the idle controller of the whole top pulls refreshes in.
  always @(posedge clk) begin
    dram_reset_n_prev <= dram_reset_n;
    hold_prev         <= init_sched_hold;
    if (rst_sync_n) begin
      for (int c = 0; c < Channels; c++) begin
        if (dram_reset_n[c] && !dram_reset_n_prev[c]) reset_rise[c] <= reset_rise[c] + 1;
        if (!dram_reset_n[c] && dram_reset_n_prev[c]) reset_fall[c] <= reset_fall[c] + 1;
      end
      if (init_sched_hold) hold_cycles <= hold_cycles + 1;
      for (int s = 0; s < NumSc; s++) begin
        for (int k = 0; k < SlotsPerCycle; k++) begin
          if (phy_slot[s][k].valid) begin
            if (init_sched_hold || hold_prev) begin
              last_cmd[s] <= 32'(phy_slot[s][k].cmd);
              prev_cmd[s] <= last_cmd[s];
            end
            if (!init_sched_hold && !hold_prev) begin
              cmd_outside_hold <= cmd_outside_hold + 1;
            end else if (cmd_count[s] < CmdLog) begin
              cmd_fields[s][cmd_count[s]] <= {
                18'b0,
                phy_slot[s][k].rank,
                phy_slot[s][k].ba,
                phy_slot[s][k].bg,
                phy_slot[s][k].ap,
                2'b00,
                5'(phy_slot[s][k].cmd)
              };
              cmd_addr[s][cmd_count[s]] <= 32'(phy_slot[s][k].addr);
              cmd_count[s] <= cmd_count[s] + 1;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  task automatic apb_transfer(input logic write, input logic [ApbAddrW-1:0] addr,
                              input logic [ApbDataW-1:0] data, input logic [3:0] strb,
                              output logic [ApbDataW-1:0] rdata, output logic err,
                              output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : '0;
    pstrb   = write ? strb : '0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 16) begin
        $display("FAIL apb transfer to 0x%03x never completed", addr);
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // Holds reset for a few cycles and starts a read in the first cycle after it
  task automatic reset_and_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] rdata,
                                output logic err, output int waits);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    while (!rst_sync_n) begin
      @(posedge clk);
      #1;
    end
    apb_transfer(1'b0, addr, '0, '0, rdata, err, waits);
  endtask

  task automatic inject_event(input int sc_mask, input logic [31:0] fields, input int row);
    cmb_err_event_t             event_value;
    cmb_err_event_t [NumSc-1:0] events;
    event_value.valid  = 1'b1;
    event_value.kind   = cmb_err_kind_e'(fields[29:28]);
    event_value.device = fields[19:16];
    event_value.bg     = fields[12:10];
    event_value.ba     = fields[9:8];
    event_value.col    = fields[6:0];
    event_value.row    = RowW'(row);
    for (int s = 0; s < NumSc; s++) begin
      events[s] = sc_mask[s] ? event_value : '0;
    end
    @(posedge clk);
    #1;
    drive_events(events);
  endtask

  function automatic int observation(input int which);
    if (which == ObsResetRise) return int'(reset_rise[0]);
    if (which == ObsResetFall) return int'(reset_fall[0]);
    if (which == ObsResetRise1) return int'(reset_rise[Channels-1]);
    if (which == ObsResetFall1) return int'(reset_fall[Channels-1]);
    if (which == ObsCmdOutsideHold) return int'(cmd_outside_hold);
    if (which == ObsHoldCycles) return int'(hold_cycles);
    if (which == ObsFreeze) return int'(init_ref_freeze);
    if (which == ObsIrq) return int'(irq);
    if (which == ObsHold) return int'(init_sched_hold);
    if (which == ObsScrubPause) return int'(init_scrub_pause);
    if ((which >= ObsLastCmd) && (which < ObsLastCmd + NumSc)) begin
      return int'(last_cmd[which-ObsLastCmd]);
    end
    if ((which >= ObsPrevCmd) && (which < ObsPrevCmd + NumSc)) begin
      return int'(prev_cmd[which-ObsPrevCmd]);
    end
    if ((which >= ObsCmdCount) && (which < ObsCmdCount + NumSc)) begin
      return int'(cmd_count[which-ObsCmdCount]);
    end
    if ((which >= ObsCmdFields) && (which < ObsCmdFields + 8 * NumSc)) begin
      return int'(cmd_fields[(which-ObsCmdFields)/8][(which-ObsCmdFields)%8]);
    end
    if ((which >= ObsCmdAddr) && (which < ObsCmdAddr + 8 * NumSc)) begin
      return int'(cmd_addr[(which-ObsCmdAddr)/8][(which-ObsCmdAddr)%8]);
    end
    case (which - ObsTim)
      0: return int'(regs_cfg.tim.rcd);
      1: return int'(regs_cfg.tim.rp);
      2: return int'(regs_cfg.tim.ras);
      3: return int'(regs_cfg.tim.rc);
      4: return int'(regs_cfg.tim.rrd_s);
      5: return int'(regs_cfg.tim.rrd_l);
      6: return int'(regs_cfg.tim.ccd_s);
      7: return int'(regs_cfg.tim.ccd_l);
      8: return int'(regs_cfg.tim.wtr_s);
      9: return int'(regs_cfg.tim.wtr_l);
      10: return int'(regs_cfg.tim.faw);
      11: return int'(regs_cfg.tim.rtp);
      12: return int'(regs_cfg.tim.wr);
      13: return int'(regs_cfg.tim.rfc_ab);
      14: return int'(regs_cfg.tim.rfc_sb);
      15: return int'(regs_cfg.tim.rtw);
      16: return int'(regs_cfg.tim.cwl);
      17: return int'(regs_cfg.tim.xs);
      18: return int'(regs_cfg.tim.xp);
      19: return int'(regs_cfg.tim.refsbrd);
      default: ;
    endcase
    case (which - ObsCfg)
      0: return int'(regs_cfg.wq_high);
      1: return int'(regs_cfg.wq_low);
      2: return int'(regs_cfg.starve_cap);
      3: return int'(regs_cfg.page_timeout);
      4: return int'(regs_cfg.hit_cap);
      5: return int'(regs_cfg.page_close);
      6: return int'(regs_cfg.ref_enable);
      7: return int'(regs_cfg.ref_postpone);
      8: return int'(regs_cfg.ref_pullin);
      9: return int'(regs_cfg.ref_interval);
      10: return int'(regs_cfg.rd_lat[0]);
      11: return int'(regs_cfg.wr_dly[0]);
      12: return int'(regs_cfg.capacity);
      13: return int'(regs_cfg.ref_same_bank);
      14: return int'(regs_cfg.rh_rfm_thresh);
      15: return int'(regs_cfg.rh_block_thresh);
      16: return int'(regs_cfg.rh_rfm_same_bank);
      17: return int'(regs_cfg.rh_ref_dec);
      18: return int'(regs_cfg.rh_rfm_dec);
      19: return int'(regs_cfg.arb_age_limit);
      20: return int'(regs_cfg.cap_window);
      21: return int'(regs_cfg.cap_lines[0]);
      22: return int'(regs_cfg.cap_lines[1]);
      23: return int'(regs_cfg.cap_lines[2]);
      24: return int'(regs_cfg.cap_lines[3]);
      25: return int'(regs_cfg.scrub_enable);
      26: return int'(regs_cfg.scrub_interval);
      27: return int'(regs_cfg.pd_idle);
      28: return int'(regs_cfg.sr_idle);
      29: return int'(regs_cfg.irq_enable);
      30: return int'(regs_cfg.corr_threshold);
      31: return int'(regs_cfg.cap_lines[4]);
      32: return int'(regs_cfg.cap_lines[5]);
      33: return int'(regs_cfg.cap_lines[6]);
      34: return int'(regs_cfg.cap_lines[7]);
      35: return int'(regs_cfg.rd_lat[1]);
      36: return int'(regs_cfg.wr_dly[1]);
      37: return int'(regs_cfg.map.ch_sel);
      38: return int'(regs_cfg.map.ch_xor);
      default: return -1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------

  initial begin
    int kind, addr, data, strb, arg, expected, mask;
    logic [ApbDataW-1:0] rdata;
    logic err;
    int waits;
    int tries;
    int failures;

    fw_init(int'(Edge), int'(Channels), WholeTop);
    while (fw_next(
        kind, addr, data, strb, arg, expected, mask
    ) != 0) begin
      rdata = '0;
      err   = 1'b0;
      waits = 0;
      case (kind)
        OpWrite: apb_transfer(1'b1, addr[ApbAddrW-1:0], data, strb[3:0], rdata, err, waits);
        OpRead: apb_transfer(1'b0, addr[ApbAddrW-1:0], '0, '0, rdata, err, waits);
        OpPoll: begin
          tries = 0;
          do begin
            apb_transfer(1'b0, addr[ApbAddrW-1:0], '0, '0, rdata, err, waits);
            tries++;
          end while (((rdata & mask) != expected) && (tries < arg));
        end
        OpEvent: inject_event(addr, data, arg);
        OpObserve: rdata = observation(addr);
        OpReset: reset_and_read(addr[ApbAddrW-1:0], rdata, err, waits);
        OpIdle: repeat (arg) @(posedge clk);
        // Drives land away from the clock edge, so no flop sees them early
        OpDrive: begin
          #1;
          drive(addr, data);
        end
        default: $display("FAIL unknown operation %0d", kind);
      endcase
      fw_result(int'(rdata), int'(err), waits);
    end
    failures = fw_report();
    if (failures != 0) begin
      $fatal(1, "regs: %0d checks failed", failures);
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    void'(fw_report());
    $fatal(1, "regs: watchdog after %0d cycles", MaxCycles);
  end

endmodule
