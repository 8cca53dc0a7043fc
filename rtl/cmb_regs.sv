// APB4 register block. It holds the configuration that every unit reads as
// one struct, the status, error log and interrupts, and a window onto the
// command list RAM in the sequencer. Read data is taken in the setup phase and
// registered, so ordinary registers answer without wait states. List reads
// wait for the RAM, and partial-strobe list writes read, merge and write back.
module cmb_regs
  import cmb_pkg::*;
#(
    parameter bit          Edge     = 1'b0,
    parameter int unsigned NumPorts = 4,
    parameter int unsigned NumSc    = 2,
    parameter int unsigned Channels = 1
) (
    input logic clk,
    input logic rst_n,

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

    output cmb_cfg_t regs_cfg,

    // Command list
    output logic                regs_init_list_start,
    output logic                regs_init_list_wr_en,
    output logic                regs_init_list_rd_en,
    output logic [ListIdxW-1:0] regs_init_list_idx,
    output logic                regs_init_list_word,
    output logic [ApbDataW-1:0] regs_init_list_wdata,
    input  logic [ApbDataW-1:0] init_regs_list_rdata,
    input  logic                init_regs_busy,
    input  logic                init_regs_done,
    input  logic                init_regs_traffic_on,
    input  logic [Channels-1:0] dram_reset_n,

    // Power commands and state
    output logic             regs_init_sr_enter,
    output logic             regs_init_sr_exit,
    input  logic             init_regs_refused,
    input  cmb_power_state_e init_regs_power,
    input  logic             init_regs_sr_pending,

    // Status and errors
    input  cmb_err_event_t [     NumSc-1:0]               dp_regs_err,
    input  logic           [     NumSc-1:0][RefDebtW-1:0] ref_regs_debt,
    input  logic           [ LineAddrW-1:0]               scrub_regs_addr,
    input  logic           [ScrubPassW-1:0]               scrub_regs_pass,
    input  logic                                          idle,
    input  logic           [     NumSc-1:0]               sc_regs_timing_quiet,
    output logic                                          irq
);

  localparam int unsigned ErrKinds = 4;
  localparam int unsigned ErrCountW = 16;
  localparam int unsigned ErrEventW = $clog2(NumSc + 1);
  localparam int unsigned BuildLineAddrW = build_axi_addr_w(Channels) - LineOffsetW;
  localparam logic [15:0] IdCode = 16'h0DD5;
  localparam logic [7:0] IdVersion = 8'h01;
  localparam logic [31:0] IdWord = {IdCode, IdVersion, 4'(NumPorts), 1'b0, 2'(Channels - 1), Edge};

  // ---------------------------------------------------------------------------
  // Plain read-write registers
  // ---------------------------------------------------------------------------

  // Word indices of the table below. The timing words come first, in
  // cmb_timing_cfg_t order from rcd.
  localparam int unsigned RwOcc0 = NumTimingRegs;
  localparam int unsigned RwPhyDly = RwOcc0 + 3;
  localparam int unsigned RwPhyDly1 = RwPhyDly + 1;
  localparam int unsigned RwMapSel0 = RwPhyDly1 + 1;
  localparam int unsigned RwMapSel1 = RwMapSel0 + 1;
  localparam int unsigned RwMapCol0 = RwMapSel1 + 1;
  localparam int unsigned RwMapCol1 = RwMapCol0 + 1;
  localparam int unsigned RwMapRow0 = RwMapCol1 + 1;
  localparam int unsigned MapRowWords = 5;
  localparam int unsigned RwXorSc = RwMapRow0 + MapRowWords;
  localparam int unsigned RwXorBg0 = RwXorSc + 1;
  localparam int unsigned RwXorBa0 = RwXorBg0 + BgW;
  localparam int unsigned RwMapCh = RwXorBa0 + BaW;
  localparam int unsigned RwXorCh = RwMapCh + 1;
  localparam int unsigned RwCapacity = RwXorCh + 1;
  localparam int unsigned RwSched = RwCapacity + 1;
  localparam int unsigned RwPage = RwSched + 1;
  localparam int unsigned RwRefresh = RwPage + 1;
  localparam int unsigned RwRefInterval = RwRefresh + 1;
  localparam int unsigned RwRowHammer0 = RwRefInterval + 1;
  localparam int unsigned RwRowHammer1 = RwRowHammer0 + 1;
  localparam int unsigned RwArbAge = RwRowHammer1 + 1;
  localparam int unsigned RwCapWindow = RwArbAge + 1;
  localparam int unsigned RwCapLines = RwCapWindow + 1;
  localparam int unsigned RwCapLines1 = RwCapLines + 1;
  localparam int unsigned RwScrubCtrl = RwCapLines1 + 1;
  localparam int unsigned RwPdIdle = RwScrubCtrl + 1;
  localparam int unsigned RwSrIdle = RwPdIdle + 1;
  localparam int unsigned RwPowerTim = RwSrIdle + 1;
  localparam int unsigned RwIrqEnable = RwPowerTim + 1;
  localparam int unsigned RwCorrThresh = RwIrqEnable + 1;
  localparam int unsigned NumRw = RwCorrThresh + 1;

  typedef logic [ApbDataW-1:0] cmb_reg_word_t;
  typedef cmb_reg_word_t [NumRw-1:0] cmb_reg_table_t;

  function automatic logic [ApbAddrW-1:0] rw_addr(int unsigned i);
    if (i < NumTimingRegs) return RegTimBase + ApbAddrW'(4 * i);
    if (i == RwOcc0) return RegOcc0;
    if (i == RwOcc0 + 1) return RegOcc1;
    if (i == RwOcc0 + 2) return RegOcc2;
    if (i == RwPhyDly) return RegPhyDly;
    if (i == RwPhyDly1) return RegPhyDly1;
    if (i == RwMapSel0) return RegMapSel0;
    if (i == RwMapSel1) return RegMapSel1;
    if (i == RwMapCol0) return RegMapCol0;
    if (i == RwMapCol1) return RegMapCol1;
    if (i < RwXorSc) return RegMapRow0 + ApbAddrW'(4 * (i - RwMapRow0));
    if (i == RwXorSc) return RegXorSc;
    if (i < RwXorBa0) return RegXorBg0 + ApbAddrW'(4 * (i - RwXorBg0));
    if (i < RwMapCh) return RegXorBa0 + ApbAddrW'(4 * (i - RwXorBa0));
    if (i == RwMapCh) return RegMapCh;
    if (i == RwXorCh) return RegXorCh;
    if (i == RwCapacity) return RegCapacity;
    if (i == RwSched) return RegSched;
    if (i == RwPage) return RegPage;
    if (i == RwRefresh) return RegRefresh;
    if (i == RwRefInterval) return RegRefInterval;
    if (i == RwRowHammer0) return RegRowHammer0;
    if (i == RwRowHammer1) return RegRowHammer1;
    if (i == RwArbAge) return RegArbAge;
    if (i == RwCapWindow) return RegCapWindow;
    if (i == RwCapLines) return RegCapLines;
    if (i == RwCapLines1) return RegCapLines1;
    if (i == RwScrubCtrl) return RegScrubCtrl;
    if (i == RwPdIdle) return RegPdIdle;
    if (i == RwSrIdle) return RegSrIdle;
    if (i == RwPowerTim) return RegPowerTim;
    if (i == RwIrqEnable) return RegIrqEnable;
    return RegCorrThresh;
  endfunction

  // The second channel's registers exist only in the two-channel build
  function automatic bit rw_exists(int unsigned i);
    if ((i == RwPhyDly1) || (i == RwMapCh) || (i == RwXorCh) || (i == RwCapLines1)) begin
      return Channels > 1;
    end
    return 1'b1;
  endfunction

  function automatic cmb_reg_word_t cap_lines_mask(int unsigned ports);
    if (ports >= 4) return '1;
    return cmb_reg_word_t'((1 << (CapLinesW * ports)) - 1);
  endfunction

  function automatic cmb_reg_word_t rw_mask(int unsigned i);
    if (!rw_exists(i)) return '0;
    if (i < NumTimingRegs) return cmb_reg_word_t'((1 << timing_width(i)) - 1);
    if (i < RwOcc0 + 2) return '1;
    if (i == RwOcc0 + 2) return cmb_reg_word_t'((1 << OccW) - 1);
    if ((i == RwPhyDly) || (i == RwPhyDly1)) return 32'h0000_3F3F;
    if (i == RwMapSel1) return 32'h0000_1F1F;
    if (i == RwMapCol1) return 32'h001F_1F1F;
    if (i == RwMapRow0 + MapRowWords - 1) return 32'h0000_001F;
    if (i < RwXorSc) return 32'h1F1F_1F1F;
    if (i == RwMapCh) return cmb_reg_word_t'((1 << MapSelW) - 1);
    if (i < RwCapacity) return cmb_reg_word_t'((1 << RowW) - 1);
    if (i == RwCapacity) return cmb_reg_word_t'((64'd1 << (BuildLineAddrW + 1)) - 1);
    if (i == RwSched) return 32'h00FF_3F3F;
    if (i == RwPage) return 32'h01FF_FFFF;
    if (i == RwRefresh) return 32'h0000_0FF3;
    if (i == RwRefInterval) return 32'h0000_FFFF;
    if (i == RwRowHammer0) return 32'h81FF_01FF;
    if (i == RwRowHammer1) return 32'h01FF_01FF;
    if (i == RwArbAge) return cmb_reg_word_t'((1 << AgeW) - 1);
    if (i == RwCapWindow) return cmb_reg_word_t'((1 << CapWindowW) - 1);
    if (i == RwCapLines) return cap_lines_mask(NumPorts);
    if (i == RwCapLines1) return (NumPorts > 4) ? cap_lines_mask(NumPorts - 4) : '0;
    if (i == RwScrubCtrl) return 32'hFFFF_0001;
    if (i == RwPdIdle) return cmb_reg_word_t'((1 << PdIdleW) - 1);
    if (i == RwSrIdle) return cmb_reg_word_t'((1 << SrIdleW) - 1);
    if (i == RwPowerTim) return 32'h00FF_00FF;
    if (i == RwIrqEnable) return cmb_reg_word_t'((1 << NumIrq) - 1);
    return cmb_reg_word_t'((1 << CorrThreshW) - 1);
  endfunction

  // Line address bit feeding each mapped bit after reset. Select 31 reads zero.
  // The two-channel build maps all 17 row bits, up to line address bit 30.
  function automatic logic [MapSelW-1:0] map_row_reset(bit edge_build, bit dual_build,
                                                       int unsigned row);
    if (dual_build) return MapSelW'(row + 14);
    if (row >= 16) return MapSelW'(31);
    return MapSelW'(row + (edge_build ? 12 : 13));
  endfunction

  function automatic cmb_reg_word_t map_row_word(bit edge_build, bit dual_build, int unsigned word);
    cmb_reg_word_t value = '0;
    for (int unsigned j = 0; j < 4; j++) begin
      if (4 * word + j < RowW) begin
        value[8*j+:MapSelW] = map_row_reset(edge_build, dual_build, 4 * word + j);
      end
    end
    return value;
  endfunction

  function automatic cmb_reg_table_t rw_reset(bit edge_build, bit dual_build);
    cmb_reg_table_t value = '0;

    // Reference timing set in tCK at 0.375 ns, rounded up
    value[0]         = 32'd43;  // rcd
    value[1]         = 32'd43;  // rp
    value[2]         = 32'd86;  // ras
    value[3]         = 32'd128;  // rc
    value[4]         = 32'd8;  // rrd_s
    value[5]         = 32'd14;  // rrd_l
    value[6]         = 32'd8;  // ccd_s
    value[7]         = 32'd14;  // ccd_l
    value[8]         = 32'd7;  // wtr_s
    value[9]         = 32'd27;  // wtr_l
    value[10]        = 32'd36;  // faw
    value[11]        = 32'd20;  // rtp
    value[12]        = 32'd80;  // wr
    value[13]        = 32'd787;  // rfc_ab
    value[14]        = 32'd347;  // rfc_sb
    value[15]        = 32'd14;  // rtw
    value[16]        = 32'd42;  // cwl
    value[17]        = 32'd814;  // xs
    value[18]        = 32'd20;  // xp
    value[19]        = 32'd80;  // refsbrd

    // Slot occupancy: ACT, RD, WR and MRW take two slots
    value[RwOcc0]    = 32'h1111_2221;
    value[RwOcc0+1]  = 32'h1111_2111;
    value[RwOcc0+2]  = 32'h0000_0001;
    value[RwPhyDly]  = 32'h0000_0608;
    value[RwPhyDly1] = dual_build ? 32'h0000_0608 : '0;

    // Address map. The two-channel build puts the channel bit above the
    // subchannel bit and shifts every other bit up by one.
    if (dual_build) begin
      value[RwMapSel0] = 32'h0B0A_0900;
      value[RwMapSel1] = 32'h0000_0D0C;
      value[RwMapCol0] = 32'h0504_0302;
      value[RwMapCol1] = 32'h0008_0706;
      value[RwMapCh]   = 32'h0000_0001;
    end else begin
      value[RwMapSel0] = edge_build ? 32'h0908_0700 : 32'h0A09_0800;
      value[RwMapSel1] = edge_build ? 32'h0000_0B0A : 32'h0000_0C0B;
      value[RwMapCol0] = 32'h0403_0201;
      value[RwMapCol1] = edge_build ? 32'h001F_0605 : 32'h0007_0605;
    end
    for (int unsigned w = 0; w < MapRowWords; w++) begin
      value[RwMapRow0+w] = map_row_word(edge_build, dual_build, w);
    end
    if (dual_build) value[RwCapacity] = 32'h8000_0000;
    else value[RwCapacity] = edge_build ? 32'h1000_0000 : 32'h2000_0000;

    // Scheduler, page policy and refresh
    value[RwSched]       = edge_build ? 32'h0020_040C : 32'h0020_0818;
    value[RwPage]        = 32'h0008_0040;
    value[RwRefresh]     = 32'h0000_0220;
    value[RwRefInterval] = 32'd1300;
    return value;
  endfunction

  localparam cmb_reg_table_t RwReset = rw_reset(Edge, Channels > 1);

  // STATUS and ERR_LOG0 have room for four subchannels
  if (NumSc > MaxSc) begin : g_too_many_subchannels
    $error("cmb_regs: %0d subchannels, the registers report %0d", NumSc, MaxSc);
  end

  // ---------------------------------------------------------------------------
  // APB phases and address decode
  // ---------------------------------------------------------------------------

  logic                apb_ready_q;
  logic                apb_capture;
  logic                apb_access;
  logic                apb_write;
  logic [ApbDataW-1:0] apb_bit_strobe;
  logic                list_window;
  logic                list_step_q;
  logic                list_wait;
  logic [   NumRw-1:0] rw_hit;
  logic                addr_hit;

  // The block answers from the first cycle after reset, and never during it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
    end
  end

  assign apb_access  = psel && penable && apb_ready_q;

  // List window: entry in paddr[8:3], word in paddr[2]
  assign list_window = (paddr[ApbAddrW-1:9] == RegListBase[ApbAddrW-1:9]) && (paddr[1:0] == 2'b00);

  always_comb begin
    for (int unsigned i = 0; i < NumRw; i++) begin
      rw_hit[i] = rw_exists(i) && (paddr == rw_addr(i));
    end
  end

  always_comb begin
    unique case (paddr)
      RegId, RegCtrl, RegStatus, RegListCtrl, RegScrubAddr, RegScrubPass, RegPowerCmd,
          RegErrStatus, RegErrCountCorr, RegErrCountUncorr, RegErrCountPoison, RegErrCountPhy,
          RegErrLog0, RegErrLog1, RegIrqStatus: begin
        addr_hit = 1'b1;
      end
      default: addr_hit = (|rw_hit) || list_window;
    endcase
  end

  // A list read waits one cycle for the RAM, a partial list write one cycle
  // for its read-modify-write. A full-strobe list write goes straight in.
  assign list_wait = apb_access && list_window && !list_step_q && !(pwrite && (&pstrb));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_step_q <= 1'b0;
    end else begin
      list_step_q <= list_wait;
    end
  end

  assign pready    = apb_ready_q && !list_wait;

  // Read data is taken in the setup phase, and again in any cycle the access
  // waits, so a transfer begun during reset still returns the current value.
  assign apb_capture = psel && !(penable && pready);
  assign apb_write = apb_access && pwrite && !list_wait;

  always_comb begin
    for (int b = 0; b < ApbDataW; b++) begin
      apb_bit_strobe[b] = pstrb[b/8];
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration storage
  // ---------------------------------------------------------------------------

  cmb_reg_table_t rw_q;
  logic           map_locked;
  logic           map_refused;
  logic           timing_locked;
  logic           timing_refused;
  logic           traffic_en_q;

  // The ports map with the live registers, so the map and the capacity only
  // change while traffic is off and nothing is left in flight.
  assign map_locked = traffic_en_q || !idle;
  assign map_refused = apb_write && map_locked && (|rw_hit[RwCapacity:RwMapSel0]);

  // A bank opened with the old tRAS would be checked against the new tRCD, so the
  // timings and occupancies change only while every bank is closed and no refresh or
  // exit wait runs. The quiet status is one cycle old, which is safe because an ACT
  // needs a queued request or a running list, and either one refuses the write too.
  assign timing_locked = map_locked || init_regs_busy || !(&sc_regs_timing_quiet);
  assign timing_refused = apb_write && timing_locked &&
      ((|rw_hit[RwPhyDly-1:0]) || rw_hit[RwPowerTim]);

  // Flops only for the defined field bits, the rest read as zero
  for (genvar i = 0; i < NumRw; i++) begin : g_rw
    localparam cmb_reg_word_t Mask = rw_mask(i);
    localparam bit MapReg = (i >= RwMapSel0) && (i <= RwCapacity);
    localparam bit TimingReg = (i < RwPhyDly) || (i == RwPowerTim);

    // A word the build lacks has no flops, so nothing reads its write
    /* verilator lint_off UNUSEDSIGNAL */
    logic word_write;
    /* verilator lint_on UNUSEDSIGNAL */

    assign word_write = apb_write && rw_hit[i] && !(MapReg && map_locked) &&
        !(TimingReg && timing_locked);

    for (genvar b = 0; b < ApbDataW; b++) begin : g_bit
      if (Mask[b]) begin : g_flop
        logic bit_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bit_q <= RwReset[i][b];
          end else if (word_write && apb_bit_strobe[b]) begin
            bit_q <= pwdata[b];
          end
        end

        assign rw_q[i][b] = bit_q;
      end else begin : g_zero
        assign rw_q[i][b] = 1'b0;
      end
    end
  end

  // Traffic enable, also set by the command list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_en_q <= 1'b0;
    end else if (init_regs_traffic_on || (apb_write && (paddr == RegCtrl) && pstrb[0])) begin
      traffic_en_q <= init_regs_traffic_on || pwdata[0];
    end
  end

  // Configuration struct
  always_comb begin
    regs_cfg             = '0;

    regs_cfg.tim.rcd     = rw_q[0][TimRcdW-1:0];
    regs_cfg.tim.rp      = rw_q[1][TimRpW-1:0];
    regs_cfg.tim.ras     = rw_q[2][TimRasW-1:0];
    regs_cfg.tim.rc      = rw_q[3][TimRcW-1:0];
    regs_cfg.tim.rrd_s   = rw_q[4][TimRrdSW-1:0];
    regs_cfg.tim.rrd_l   = rw_q[5][TimRrdLW-1:0];
    regs_cfg.tim.ccd_s   = rw_q[6][TimCcdSW-1:0];
    regs_cfg.tim.ccd_l   = rw_q[7][TimCcdLW-1:0];
    regs_cfg.tim.wtr_s   = rw_q[8][TimWtrSW-1:0];
    regs_cfg.tim.wtr_l   = rw_q[9][TimWtrLW-1:0];
    regs_cfg.tim.faw     = rw_q[10][TimFawW-1:0];
    regs_cfg.tim.rtp     = rw_q[11][TimRtpW-1:0];
    regs_cfg.tim.wr      = rw_q[12][TimWrW-1:0];
    regs_cfg.tim.rfc_ab  = rw_q[13][TimRfcAbW-1:0];
    regs_cfg.tim.rfc_sb  = rw_q[14][TimRfcSbW-1:0];
    regs_cfg.tim.rtw     = rw_q[15][TimRtwW-1:0];
    regs_cfg.tim.cwl     = rw_q[16][TimCwlW-1:0];
    regs_cfg.tim.xs      = rw_q[17][TimXsW-1:0];
    regs_cfg.tim.xp      = rw_q[18][TimXpW-1:0];
    regs_cfg.tim.refsbrd = rw_q[19][TimRefSbRdW-1:0];

    for (int unsigned c = 0; c < NumCmdCodes; c++) begin
      regs_cfg.occ[c] = rw_q[RwOcc0+c/8][4*(c%8)+:OccW];
    end

    regs_cfg.rd_lat = '0;
    regs_cfg.wr_dly = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      regs_cfg.rd_lat[c] = rw_q[RwPhyDly+c][DelayW-1:0];
      regs_cfg.wr_dly[c] = rw_q[RwPhyDly+c][8+:DelayW];
    end

    regs_cfg.map.sc_sel = rw_q[RwMapSel0][MapSelW-1:0];
    for (int unsigned g = 0; g < BgW; g++) begin
      regs_cfg.map.bg_sel[g] = rw_q[RwMapSel0][8*(g+1)+:MapSelW];
    end
    for (int unsigned a = 0; a < BaW; a++) begin
      regs_cfg.map.ba_sel[a] = rw_q[RwMapSel1][8*a+:MapSelW];
    end
    for (int unsigned c = 0; c < ColLineW; c++) begin
      regs_cfg.map.col_sel[c] = rw_q[RwMapCol0+c/4][8*(c%4)+:MapSelW];
    end
    for (int unsigned r = 0; r < RowW; r++) begin
      regs_cfg.map.row_sel[r] = rw_q[RwMapRow0+r/4][8*(r%4)+:MapSelW];
    end
    regs_cfg.map.sc_xor = rw_q[RwXorSc][RowW-1:0];
    for (int unsigned g = 0; g < BgW; g++) begin
      regs_cfg.map.bg_xor[g] = rw_q[RwXorBg0+g][RowW-1:0];
    end
    for (int unsigned a = 0; a < BaW; a++) begin
      regs_cfg.map.ba_xor[a] = rw_q[RwXorBa0+a][RowW-1:0];
    end

    // One channel has no channel bit, so its select stays on the zero input
    if (Channels > 1) begin
      regs_cfg.map.ch_sel = rw_q[RwMapCh][MapSelW-1:0];
      regs_cfg.map.ch_xor = rw_q[RwXorCh][RowW-1:0];
    end else begin
      regs_cfg.map.ch_sel = MapSelW'(31);
      regs_cfg.map.ch_xor = '0;
    end
    regs_cfg.capacity         = rw_q[RwCapacity][LineAddrW:0];

    regs_cfg.wq_high          = rw_q[RwSched][QueueIdxW:0];
    regs_cfg.wq_low           = rw_q[RwSched][8+:QueueIdxW+1];
    regs_cfg.starve_cap       = rw_q[RwSched][16+:CapW];
    regs_cfg.page_timeout     = rw_q[RwPage][PageTimeoutW-1:0];
    regs_cfg.hit_cap          = rw_q[RwPage][16+:CapW];
    regs_cfg.page_close       = rw_q[RwPage][24];
    regs_cfg.ref_enable       = rw_q[RwRefresh][0];
    regs_cfg.ref_postpone     = rw_q[RwRefresh][4+:RefDebtW];
    regs_cfg.ref_pullin       = rw_q[RwRefresh][8+:RefDebtW];
    regs_cfg.ref_interval     = rw_q[RwRefInterval][RefIntervalW-1:0];
    regs_cfg.ref_same_bank    = rw_q[RwRefresh][1];

    regs_cfg.rh_rfm_thresh    = rw_q[RwRowHammer0][RhCountW-1:0];
    regs_cfg.rh_block_thresh  = rw_q[RwRowHammer0][16+:RhCountW];
    regs_cfg.rh_rfm_same_bank = rw_q[RwRowHammer0][31];
    regs_cfg.rh_ref_dec       = rw_q[RwRowHammer1][RhCountW-1:0];
    regs_cfg.rh_rfm_dec       = rw_q[RwRowHammer1][16+:RhCountW];

    regs_cfg.arb_age_limit    = rw_q[RwArbAge][AgeW-1:0];
    regs_cfg.cap_window       = rw_q[RwCapWindow][CapWindowW-1:0];
    for (int unsigned p = 0; p < MaxPorts; p++) begin
      regs_cfg.cap_lines[p] = rw_q[RwCapLines+p/4][CapLinesW*(p%4)+:CapLinesW];
    end

    regs_cfg.scrub_enable   = rw_q[RwScrubCtrl][0];
    regs_cfg.scrub_interval = rw_q[RwScrubCtrl][16+:ScrubIntervalW];
    regs_cfg.pd_idle        = rw_q[RwPdIdle][PdIdleW-1:0];
    regs_cfg.sr_idle        = rw_q[RwSrIdle][SrIdleW-1:0];
    regs_cfg.pd_min_tck     = rw_q[RwPowerTim][PowerTimW-1:0];
    regs_cfg.sr_min_tck     = rw_q[RwPowerTim][16+:PowerTimW];
    regs_cfg.irq_enable     = rw_q[RwIrqEnable][NumIrq-1:0];
    regs_cfg.corr_threshold = rw_q[RwCorrThresh][CorrThreshW-1:0];

    regs_cfg.traffic_enable = traffic_en_q;
  end

  // ---------------------------------------------------------------------------
  // Error status, counters and log
  // ---------------------------------------------------------------------------

  logic [ErrKinds-1:0]                err_seen;
  logic [ErrKinds-1:0][ErrEventW-1:0] err_events;
  logic [ErrKinds-1:0]                err_status_q;
  logic [ErrKinds-1:0][ErrCountW-1:0] err_count_q;
  logic [ErrKinds-1:0]                err_count_clear;

  always_comb begin
    for (int k = 0; k < ErrKinds; k++) begin
      err_events[k] = '0;
      for (int s = 0; s < NumSc; s++) begin
        if (dp_regs_err[s].valid && (dp_regs_err[s].kind == cmb_err_kind_e'(k))) begin
          err_events[k] = err_events[k] + ErrEventW'(1);
        end
      end
      err_seen[k] = (err_events[k] != '0);
    end
  end

  for (genvar k = 0; k < ErrKinds; k++) begin : g_err
    logic [ErrCountW:0] count_sum;

    assign err_count_clear[k] = apb_write && (paddr == RegErrCountCorr + ApbAddrW'(4 * k));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_status_q[k] <= 1'b0;
      end else if (err_seen[k]) begin
        err_status_q[k] <= 1'b1;
      end else if (apb_write && (paddr == RegErrStatus) && pstrb[0] && pwdata[k]) begin
        err_status_q[k] <= 1'b0;
      end
    end

    // Saturating count. Events in the clearing cycle are counted after it.
    assign count_sum = (err_count_clear[k] ? '0 : {1'b0, err_count_q[k]}) +
        (ErrCountW + 1)'(err_events[k]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_count_q[k] <= '0;
      end else if (err_seen[k] || err_count_clear[k]) begin
        err_count_q[k] <= count_sum[ErrCountW] ? '1 : count_sum[ErrCountW-1:0];
      end
    end
  end

  // First event since the log was cleared. The lowest subchannel wins a tie,
  // and every event it beats counts as an overflow.
  cmb_err_event_t              log_event_q;
  logic                        log_valid_q;
  logic                        log_overflow_q;
  logic           [ScIdxW-1:0] log_sc_q;
  logic           [ NumSc-1:0] log_valid_sc;
  cmb_err_event_t              log_capture_event;
  logic           [ScIdxW-1:0] log_capture_sc;
  logic                        log_clear;
  logic                        log_capture;
  logic                        log_event;
  logic                        log_several;
  logic                        log_lost;

  // The last subchannel is the default, because nothing is captured without
  // an event, and that saves a gate on every bit of the log
  always_comb begin
    log_capture_event = dp_regs_err[NumSc-1];
    log_capture_sc    = ScIdxW'(NumSc - 1);
    for (int s = NumSc - 1; s >= 0; s--) begin
      log_valid_sc[s] = dp_regs_err[s].valid;
      if ((s < NumSc - 1) && dp_regs_err[s].valid) begin
        log_capture_event = dp_regs_err[s];
        log_capture_sc    = ScIdxW'(s);
      end
    end
  end

  assign log_event = |log_valid_sc;
  assign log_several = |(log_valid_sc & (log_valid_sc - NumSc'(1)));
  assign log_clear = apb_write && (paddr == RegErrLog0);
  assign log_capture = (!log_valid_q || log_clear) && log_event;
  assign log_lost = log_capture ? log_several : log_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
    end else if (log_capture || log_clear) begin
      log_valid_q <= log_capture;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_overflow_q <= 1'b0;
    end else if (log_lost || log_clear) begin
      log_overflow_q <= log_lost;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_event_q <= '0;
      log_sc_q    <= '0;
    end else if (log_capture) begin
      log_event_q <= log_capture_event;
      log_sc_q    <= log_capture_sc;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  // The corrected source compares the counter after its update, one cycle
  // behind the event, to keep the 32-bit add and compare in separate cycles.
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;
  logic [NumIrq-1:0] irq_status_q;
  logic              irq_q;
  logic              corr_event_q;
  logic              list_done_q;
  logic [ NumSc-1:0] debt_at_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_event_q <= 1'b0;
      list_done_q  <= 1'b0;
    end else begin
      corr_event_q <= err_seen[ERR_CORRECTED];
      list_done_q  <= init_regs_done;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSc; s++) begin
      debt_at_limit[s] = (ref_regs_debt[s] != '0) && (ref_regs_debt[s] >= regs_cfg.ref_postpone);
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[IrqCorrected]     = corr_event_q &&
        (err_count_q[ERR_CORRECTED] > ErrCountW'(regs_cfg.corr_threshold));
    irq_set[IrqUncorrectable] = err_seen[ERR_UNCORRECTABLE];
    irq_set[IrqPoisoned] = err_seen[ERR_POISONED];
    irq_set[IrqPhyProtocol] = err_seen[ERR_PHY_PROTOCOL];
    irq_set[IrqRefDebt] = |debt_at_limit;
    irq_set[IrqListDone] = init_regs_done && !list_done_q;
  end

  assign irq_clear = (apb_write && (paddr == RegIrqStatus) && pstrb[0]) ? pwdata[NumIrq-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set != '0) || (irq_clear != '0)) begin
      irq_status_q <= irq_set | (irq_status_q & ~irq_clear);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & regs_cfg.irq_enable);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  logic [      ApbDataW-1:0] read_word;
  logic [      ApbDataW-1:0] prdata_q;
  logic                      pslverr_q;
  logic [BuildLineAddrW-1:0] scrub_line;

  assign scrub_line = scrub_regs_addr[BuildLineAddrW-1:0];

  // The register hits are one-hot, so an AND-OR select replaces the priority
  // chain, which cost about 900 cells.
  always_comb begin
    read_word = '0;
    for (int unsigned i = 0; i < NumRw; i++) begin
      read_word = read_word | (rw_q[i] & {ApbDataW{rw_hit[i]}});
    end

    unique case (paddr)
      RegId:             read_word = IdWord;
      RegCtrl:           read_word[0] = traffic_en_q;
      RegStatus: begin
        read_word[0]     = init_regs_busy;
        read_word[1]     = init_regs_done;
        read_word[2]     = dram_reset_n[0];
        read_word[3]     = traffic_en_q;
        read_word[4]     = idle;
        read_word[11:8]  = ref_regs_debt[0];
        read_word[15:12] = ref_regs_debt[1];
        read_word[17:16] = init_regs_power;
        read_word[18]    = init_regs_sr_pending;

        // Second channel
        for (int c = 1; c < Channels; c++) begin
          read_word[4+c] = dram_reset_n[c];
        end
        for (int s = 2; s < NumSc; s++) begin
          read_word[20+4*(s-2)+:RefDebtW] = ref_regs_debt[s];
        end
      end
      RegScrubAddr:      read_word[BuildLineAddrW-1:0] = scrub_line;
      RegScrubPass:      read_word[ScrubPassW-1:0] = scrub_regs_pass;
      RegErrStatus:      read_word[ErrKinds-1:0] = err_status_q;
      RegErrCountCorr:   read_word = ApbDataW'(err_count_q[ERR_CORRECTED]);
      RegErrCountUncorr: read_word = ApbDataW'(err_count_q[ERR_UNCORRECTABLE]);
      RegErrCountPoison: read_word = ApbDataW'(err_count_q[ERR_POISONED]);
      RegErrCountPhy:    read_word = ApbDataW'(err_count_q[ERR_PHY_PROTOCOL]);
      RegErrLog0: begin
        read_word[31]    = log_valid_q;
        read_word[30]    = log_overflow_q;
        read_word[29:28] = log_event_q.kind;
        read_word[24]    = log_sc_q[0];
        read_word[25+:ChannelW] = log_sc_q[1+:ChannelW];
        read_word[19:16] = log_event_q.device;
        read_word[12:10] = log_event_q.bg;
        read_word[9:8]   = log_event_q.ba;
        read_word[6:0]   = log_event_q.col;
      end
      RegErrLog1:        read_word[RowW-1:0] = log_event_q.row;
      RegIrqStatus:      read_word[NumIrq-1:0] = irq_status_q;
      default:           ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (apb_capture) begin
      prdata_q  <= read_word;
      pslverr_q <= !addr_hit;
    end
  end

  assign prdata = (list_window && list_step_q) ? init_regs_list_rdata : prdata_q;
  // A refused power command, list start, map or timing write ends in an error
  assign pslverr = apb_access && (pslverr_q || (apb_write && init_regs_refused) || map_refused ||
                                  timing_refused);

  // ---------------------------------------------------------------------------
  // Command list window and start
  // ---------------------------------------------------------------------------

  logic list_first;
  logic list_setup_read;

  assign list_first = apb_access && list_window && !list_step_q;

  assign regs_init_list_idx = paddr[3+:ListIdxW];
  assign regs_init_list_word = paddr[2];
  // A full-strobe list write reads its entry in the setup phase, so the
  // sequencer can merge the other word into the write of the access phase.
  assign list_setup_read = psel && !penable && apb_ready_q && list_window && pwrite && (&pstrb);
  assign regs_init_list_rd_en = (list_first && !(pwrite && (&pstrb))) || list_setup_read;
  assign regs_init_list_wr_en = apb_write && list_window;

  always_comb begin
    for (int b = 0; b < ApbDataW; b++) begin
      regs_init_list_wdata[b] = (apb_bit_strobe[b] || !list_step_q) ? pwdata[b] :
          init_regs_list_rdata[b];
    end
  end

  assign regs_init_list_start = apb_write && (paddr == RegListCtrl) && pstrb[0] && pwdata[0];

  // Power commands
  assign regs_init_sr_enter = apb_write && (paddr == RegPowerCmd) && pstrb[0] && pwdata[0];
  assign regs_init_sr_exit = apb_write && (paddr == RegPowerCmd) && pstrb[0] && pwdata[1];

  logic unused_inputs;
  // The single-channel builds have one line address bit fewer
  assign unused_inputs = ^{pprot, log_event_q.valid, scrub_regs_addr[LineAddrW-1]};

endmodule
