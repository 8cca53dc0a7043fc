// Shared definitions of the Cumbrae-DDRC memory controller
package cmb_pkg;

  // ---------------------------------------------------------------------------
  // Sizes common to both builds
  // ---------------------------------------------------------------------------

  // AXI
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiAddrW = 37;  // widest build; the others zero-extend 36 bits
  localparam int unsigned AxiIdW = 8;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiQosW = 4;
  localparam int unsigned MaxPorts = 8;
  localparam int unsigned PortW = 3;

  // Lines
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineW = LineBytes * 8;
  localparam int unsigned LineOffsetW = 6;
  localparam int unsigned LineAddrW = AxiAddrW - LineOffsetW;

  // Port resources
  localparam int unsigned ReturnSlots = 32;
  localparam int unsigned ReturnSlotW = 5;
  localparam int unsigned WriteBufLines = 32;
  localparam int unsigned WriteBufW = 5;
  localparam int unsigned StrobeIdxW = 2;

  // Channels and subchannels. Subchannel s belongs to channel s / 2.
  localparam int unsigned MaxChannels = 2;
  localparam int unsigned ChannelW = 1;
  localparam int unsigned MaxSc = 4;
  localparam int unsigned ScIdxW = 2;

  // DRAM organisation
  localparam int unsigned BgW = 3;
  localparam int unsigned BaW = 2;
  localparam int unsigned BankW = BgW + BaW;
  localparam int unsigned NumBg = 1 << BgW;
  localparam int unsigned NumBa = 1 << BaW;
  localparam int unsigned NumBanks = 1 << BankW;
  localparam int unsigned RowW = 17;
  localparam int unsigned ColLineW = 7;
  localparam int unsigned SlotAddrW = RowW;

  // PHY word
  localparam int unsigned SlotsPerCycle = 8;
  localparam int unsigned SlotIdxW = 3;
  localparam int unsigned DramBeats = 16;
  localparam int unsigned DramBeatW = 40;
  localparam int unsigned PhyDataW = DramBeats * DramBeatW;
  localparam int unsigned BurstTck = 8;

  // Queues
  localparam int unsigned QueueIdxW = 5;
  localparam int unsigned MergeBufs = 2;
  localparam int unsigned MergeBufW = 1;

  // Configuration widths
  localparam int unsigned TckW = 11;  // widest timing field
  localparam int unsigned OccW = 4;
  localparam int unsigned DelayW = 6;
  localparam int unsigned MapSelW = 5;
  localparam int unsigned RefIntervalW = 16;
  localparam int unsigned RefDebtW = 4;
  localparam int unsigned PageTimeoutW = 16;
  localparam int unsigned CapW = 8;

  // Row hammer, arbiter, scrub, power and interrupt configuration
  localparam int unsigned RhCountW = 9;
  localparam int unsigned AgeW = 10;
  localparam int unsigned CapWindowW = 12;
  localparam int unsigned CapLinesW = 8;
  localparam int unsigned ScrubIntervalW = 16;
  localparam int unsigned ScrubPassW = 16;
  localparam int unsigned PdIdleW = 16;
  localparam int unsigned SrIdleW = 24;
  localparam int unsigned PowerTimW = 8;
  localparam int unsigned CorrThreshW = 16;

  // Command list
  localparam int unsigned ListEntries = 64;
  localparam int unsigned ListIdxW = 6;
  localparam int unsigned ListEntryW = 49;
  localparam int unsigned ListWaitW = 16;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------

  function automatic int unsigned build_ports(bit edge_build, int unsigned channels);
    if (channels > 1) return MaxPorts;
    return edge_build ? 2 : 4;
  endfunction

  function automatic int unsigned build_subchannels(int unsigned channels);
    return 2 * channels;
  endfunction

  function automatic int unsigned build_axi_addr_w(int unsigned channels);
    return (channels > 1) ? AxiAddrW : AxiAddrW - 1;
  endfunction

  function automatic int unsigned build_queue_depth(bit edge_build);
    return edge_build ? 16 : 32;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI response codes
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } cmb_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } cmb_burst_e;

  // ---------------------------------------------------------------------------
  // DRAM command encoding of a slot
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    CMD_NOP   = 5'd0,
    CMD_ACT   = 5'd1,
    CMD_RD    = 5'd2,
    CMD_WR    = 5'd3,
    CMD_PRE   = 5'd4,
    CMD_PREA  = 5'd5,
    CMD_PRESB = 5'd6,
    CMD_REFAB = 5'd7,
    CMD_REFSB = 5'd8,
    CMD_RFMAB = 5'd9,
    CMD_RFMSB = 5'd10,
    CMD_MRW   = 5'd11,
    CMD_MPC   = 5'd12,
    CMD_SRE   = 5'd13,
    CMD_SRX   = 5'd14,
    CMD_PDE   = 5'd15,
    CMD_PDX   = 5'd16
  } cmb_cmd_e;

  localparam int unsigned NumCmdCodes = 17;

  // A command in its first slot. Slots it occupies after the first carry valid low.
  // addr is the row (ACT), {column line, 4'b0} (RD, WR) or {MR address, operand} (MRW, MPC).
  typedef struct packed {
    logic                 valid;
    cmb_cmd_e             cmd;
    logic                 rank;
    logic [BgW-1:0]       bg;
    logic [BaW-1:0]       ba;
    logic [SlotAddrW-1:0] addr;
    logic                 ap;
  } cmb_slot_t;

  typedef cmb_slot_t [SlotsPerCycle-1:0] cmb_slot_vec_t;

  // ---------------------------------------------------------------------------
  // Line requests: port to arbiter to queue
  // ---------------------------------------------------------------------------

  // Request as it leaves a port or the scrubber. The port computes only the
  // subchannel bit and the range check, and the arbiter's mapper fills in the
  // DRAM address of the granted request.
  typedef struct packed {
    logic [PortW-1:0]       port;
    logic                   write;
    logic                   partial;
    logic                   scrub;
    logic [WriteBufW-1:0]   wbuf;
    logic [StrobeIdxW-1:0]  strobe_idx;
    logic [ReturnSlotW-1:0] rslot;
    logic [AxiQosW-1:0]     qos;
    logic [LineAddrW-1:0]   line;
  } cmb_port_req_t;

  // Request as it enters a queue

  typedef struct packed {
    logic [PortW-1:0]       port;
    logic                   write;
    logic                   partial;
    logic                   scrub;
    logic [WriteBufW-1:0]   wbuf;
    logic [StrobeIdxW-1:0]  strobe_idx;
    logic [ReturnSlotW-1:0] rslot;
    logic [AxiQosW-1:0]     qos;
    logic [BgW-1:0]         bg;
    logic [BaW-1:0]         ba;
    logic [RowW-1:0]        row;
    logic [ColLineW-1:0]    col;
  } cmb_line_req_t;

  // Mapped address of a line inside a subchannel, as returned by the mapper
  typedef struct packed {
    logic                ch;
    logic                sc;
    logic [BgW-1:0]      bg;
    logic [BaW-1:0]      ba;
    logic [RowW-1:0]     row;
    logic [ColLineW-1:0] col;
    logic                out_of_range;
  } cmb_map_addr_t;

  // ---------------------------------------------------------------------------
  // Scheduler, timing engine and packer
  // ---------------------------------------------------------------------------

  // Per-bank command legality for the current cycle, from registered timing state
  typedef struct packed {
    logic [NumBanks-1:0] open;
    logic [NumBanks-1:0] act_ok;
    logic [NumBanks-1:0] rd_ok;
    logic [NumBanks-1:0] wr_ok;
    logic [NumBanks-1:0] pre_ok;
    logic                refab_ok;
    logic [NumBa-1:0]    refsb_ok;
  } cmb_bank_ready_t;

  // Pick slots of stage two, in packer order
  typedef enum logic [1:0] {
    PICK_CAS   = 2'd0,
    PICK_ACT   = 2'd1,
    PICK_PRE   = 2'd2,
    PICK_MAINT = 2'd3
  } cmb_pick_e;

  localparam int unsigned NumPicks = 4;

  // A placed command reported back to the timing engine
  typedef struct packed {
    logic                valid;
    cmb_cmd_e            cmd;
    logic [BgW-1:0]      bg;
    logic [BaW-1:0]      ba;
    logic [RowW-1:0]     row;
    logic                ap;
    logic [SlotIdxW-1:0] slot;
  } cmb_issue_t;

  // Refresh, refresh management and activate blocking toward the scheduler.
  // A same-bank command covers bank index ba in every bank group.
  typedef struct packed {
    logic                pending;
    logic                urgent;
    logic                same_bank;
    logic [BaW-1:0]      ba;
    logic                rfm_pending;
    logic                rfm_same_bank;
    logic [BaW-1:0]      rfm_ba;
    logic [NumBanks-1:0] act_block;
  } cmb_ref_req_t;

  // Queue entry as selection reads it. The read queue leaves the write fields
  // at zero and the write queue the merge flag, and the queue stores none of them.
  typedef struct packed {
    logic                 valid;
    logic [BgW-1:0]       bg;
    logic [BaW-1:0]       ba;
    logic [RowW-1:0]      row;
    logic [ColLineW-1:0]  col;
    logic                 row_hit;
    logic                 late;
    logic                 dep_valid;
    logic [QueueIdxW-1:0] dep_idx;
    logic                 latest;
    logic                 merge;
    logic                 partial;
    logic                 scrub;
    logic                 port_odd;
    logic                 mbuf_valid;
    logic [MergeBufW-1:0] mbuf;
  } cmb_queue_entry_t;

  // What only the issued entry reads, kept in a register file beside its queue
  typedef struct packed {
    logic [PortW-1:0]       port;
    logic [ReturnSlotW-1:0] rslot;
    logic [WriteBufW-1:0]   wbuf;
    logic [StrobeIdxW-1:0]  strobe_idx;
    logic                   partial;
    logic                   scrub;
    logic                   merge;
    logic [RowW-1:0]        row;
    logic [ColLineW-1:0]    col;
    logic [QueueIdxW-1:0]   partner;
  } cmb_queue_payload_t;

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ECC_CLEAN         = 2'd0,
    ECC_CORRECTED     = 2'd1,
    ECC_UNCORRECTABLE = 2'd2,
    ECC_POISONED      = 2'd3
  } cmb_ecc_status_e;

  typedef enum logic [1:0] {
    DEST_PORT  = 2'd0,
    DEST_MERGE = 2'd1,
    DEST_SCRUB = 2'd2
  } cmb_dest_e;

  // Read tag pushed when a RD is placed
  typedef struct packed {
    logic                   valid;
    cmb_dest_e              dest;
    logic [PortW-1:0]       port;
    logic [ReturnSlotW-1:0] rslot;
    logic [MergeBufW-1:0]   mbuf;
    logic [BgW-1:0]         bg;
    logic [BaW-1:0]         ba;
    logic [RowW-1:0]        row;
    logic [ColLineW-1:0]    col;
  } cmb_rd_tag_t;

  // Write descriptor given when a WR is placed
  typedef struct packed {
    logic                  valid;
    logic [PortW-1:0]      port;
    logic [WriteBufW-1:0]  wbuf;
    logic                  partial;
    logic [StrobeIdxW-1:0] strobe_idx;
    logic                  scrub;
    logic [MergeBufW-1:0]  mbuf;
  } cmb_wr_issue_t;

  // Write data fetch from a port's write buffer
  typedef struct packed {
    logic                  valid;
    logic [WriteBufW-1:0]  wbuf;
    logic                  partial;
    logic [StrobeIdxW-1:0] strobe_idx;
  } cmb_fetch_req_t;

  typedef struct packed {
    logic [LineW-1:0]     data;
    logic [LineBytes-1:0] strobe;
  } cmb_fetch_data_t;

  // Read line returned to a port's return bank
  typedef struct packed {
    logic                   valid;
    logic [PortW-1:0]       port;
    logic [ReturnSlotW-1:0] rslot;
    cmb_resp_e              resp;
    logic [LineW-1:0]       data;
  } cmb_ret_t;

  // Error event toward the register block
  typedef enum logic [1:0] {
    ERR_CORRECTED     = 2'd0,
    ERR_UNCORRECTABLE = 2'd1,
    ERR_POISONED      = 2'd2,
    ERR_PHY_PROTOCOL  = 2'd3
  } cmb_err_kind_e;

  typedef struct packed {
    logic                valid;
    cmb_err_kind_e       kind;
    logic [BgW-1:0]      bg;
    logic [BaW-1:0]      ba;
    logic [RowW-1:0]     row;
    logic [ColLineW-1:0] col;
    logic [3:0]          device;
  } cmb_err_event_t;

  // ---------------------------------------------------------------------------
  // ECC section (owned by ECC designer)
  // ---------------------------------------------------------------------------

  localparam int unsigned EccSymW = 8;
  localparam int unsigned EccSyms = 10;
  localparam int unsigned EccDataSyms = 8;
  localparam int unsigned EccCodewords = 8;
  localparam int unsigned EccPosW = 4;
  localparam int unsigned EccDeviceW = 4;

  // Codeword index is the symbol position, data index i is position i + 2
  typedef logic [EccSymW-1:0] cmb_ecc_sym_t;
  typedef cmb_ecc_sym_t [EccSyms-1:0] cmb_ecc_cw_t;
  typedef cmb_ecc_sym_t [EccDataSyms-1:0] cmb_ecc_data_t;

  // GF(2^8) with field polynomial 0x11D and alpha = 2
  localparam cmb_ecc_sym_t EccFieldPolyLow = 8'h1d;
  localparam cmb_ecc_sym_t EccInvOnePlusAlpha = 8'hf4;

  // Meant for a constant operand b, which reduces it to an XOR network
  function automatic cmb_ecc_sym_t ecc_gf_mul(cmb_ecc_sym_t a, cmb_ecc_sym_t b);
    cmb_ecc_sym_t product;
    cmb_ecc_sym_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < EccSymW; i++) begin
      if (b[i]) product ^= shifted;
      shifted = {shifted[EccSymW-2:0], 1'b0} ^ (shifted[EccSymW-1] ? EccFieldPolyLow : '0);
    end
    return product;
  endfunction

  function automatic cmb_ecc_sym_t ecc_alpha_pow(int unsigned j);
    cmb_ecc_sym_t power;
    power = 8'h01;
    for (int unsigned i = 0; i < j; i++) power = ecc_gf_mul(power, 8'h02);
    return power;
  endfunction

  // Poison constants chosen and checked by dv/ecc/gen_ecc_vectors.py
  localparam cmb_ecc_sym_t EccPoisonS0 = 8'h60;
  localparam cmb_ecc_sym_t EccPoisonS1 = 8'h02;
  localparam cmb_ecc_cw_t [EccCodewords-1:0] EccPoisonWord = '{
    '{8'h28, 8'h5f, 8'hdc, 8'hf6, 8'hfa, 8'h5d, 8'h48, 8'h39, 8'h16, 8'hfd},
    '{8'hb9, 8'haf, 8'ha6, 8'h17, 8'h58, 8'h89, 8'hb9, 8'haf, 8'ha6, 8'ha6},
    '{8'h83, 8'ha2, 8'hab, 8'h4b, 8'hab, 8'h78, 8'h11, 8'he5, 8'he4, 8'h62},
    '{8'hce, 8'h0e, 8'hd8, 8'h64, 8'hfd, 8'h72, 8'hc6, 8'h32, 8'h49, 8'h2e},
    '{8'hdb, 8'hbc, 8'h4d, 8'h89, 8'hdf, 8'he7, 8'h1f, 8'h46, 8'hca, 8'h68},
    '{8'h40, 8'hf2, 8'hd1, 8'h65, 8'hbc, 8'h66, 8'hd8, 8'h95, 8'hb7, 8'h46},
    '{8'h7d, 8'hc4, 8'h01, 8'h50, 8'h7c, 8'h08, 8'hc8, 8'hc2, 8'h69, 8'h9f},
    '{8'had, 8'hae, 8'h45, 8'hc7, 8'hd6, 8'hb1, 8'h56, 8'h8a, 8'h1b, 8'h41}
  };

  // ---------------------------------------------------------------------------
  // Interrupt sources, bit positions of IRQ_STATUS and IRQ_ENABLE
  // ---------------------------------------------------------------------------

  localparam int unsigned NumIrq = 6;
  localparam int unsigned IrqCorrected = 0;
  localparam int unsigned IrqUncorrectable = 1;
  localparam int unsigned IrqPoisoned = 2;
  localparam int unsigned IrqPhyProtocol = 3;
  localparam int unsigned IrqRefDebt = 4;
  localparam int unsigned IrqListDone = 5;

  // Power state reported by the sequencer
  typedef enum logic [1:0] {
    PWR_ACTIVE       = 2'd0,
    PWR_POWER_DOWN   = 2'd1,
    PWR_SELF_REFRESH = 2'd2,
    PWR_EXITING      = 2'd3
  } cmb_power_state_e;

  // ---------------------------------------------------------------------------
  // Configuration from the register block
  // ---------------------------------------------------------------------------

  // Timing field widths, each from the largest value a DDR5 device needs at tCK 0.375 ns
  localparam int unsigned TimRcdW = 6;
  localparam int unsigned TimRpW = 6;
  localparam int unsigned TimRasW = 7;
  localparam int unsigned TimRcW = 8;
  localparam int unsigned TimRrdSW = 5;
  localparam int unsigned TimRrdLW = 5;
  localparam int unsigned TimCcdSW = 5;
  localparam int unsigned TimCcdLW = 6;
  localparam int unsigned TimWtrSW = 5;
  localparam int unsigned TimWtrLW = 6;
  localparam int unsigned TimFawW = 7;
  localparam int unsigned TimRtpW = 5;
  localparam int unsigned TimWrW = 7;
  localparam int unsigned TimRfcAbW = 11;
  localparam int unsigned TimRfcSbW = 10;
  localparam int unsigned TimRtwW = 6;
  localparam int unsigned TimCwlW = 7;
  localparam int unsigned TimXsW = 11;
  localparam int unsigned TimXpW = 6;
  localparam int unsigned TimRefSbRdW = 8;

  // Width of timing register i, in cmb_timing_cfg_t order from rcd
  function automatic int unsigned timing_width(int unsigned i);
    case (i)
      0: return TimRcdW;
      1: return TimRpW;
      2: return TimRasW;
      3: return TimRcW;
      4: return TimRrdSW;
      5: return TimRrdLW;
      6: return TimCcdSW;
      7: return TimCcdLW;
      8: return TimWtrSW;
      9: return TimWtrLW;
      10: return TimFawW;
      11: return TimRtpW;
      12: return TimWrW;
      13: return TimRfcAbW;
      14: return TimRfcSbW;
      15: return TimRtwW;
      16: return TimCwlW;
      17: return TimXsW;
      18: return TimXpW;
      default: return TimRefSbRdW;
    endcase
  endfunction

  typedef struct packed {
    logic [TimRcdW-1:0]   rcd;
    logic [TimRpW-1:0]    rp;
    logic [TimRasW-1:0]   ras;
    logic [TimRcW-1:0]    rc;
    logic [TimRrdSW-1:0]  rrd_s;
    logic [TimRrdLW-1:0]  rrd_l;
    logic [TimCcdSW-1:0]  ccd_s;
    logic [TimCcdLW-1:0]  ccd_l;
    logic [TimWtrSW-1:0]  wtr_s;
    logic [TimWtrLW-1:0]  wtr_l;
    logic [TimFawW-1:0]   faw;
    logic [TimRtpW-1:0]   rtp;
    logic [TimWrW-1:0]    wr;
    logic [TimRfcAbW-1:0] rfc_ab;
    logic [TimRfcSbW-1:0] rfc_sb;
    logic [TimRtwW-1:0]   rtw;
    logic [TimCwlW-1:0]   cwl;
    logic [TimXsW-1:0]    xs;
    logic [TimXpW-1:0]    xp;
    logic [TimRefSbRdW-1:0] refsbrd;
  } cmb_timing_cfg_t;

  // Line address bit select per mapped bit. Value 31 gives a constant zero, and
  // so does 30 in the builds whose line address has 30 bits.
  typedef struct packed {
    logic [MapSelW-1:0]                ch_sel;
    logic [RowW-1:0]                   ch_xor;
    logic [MapSelW-1:0]                sc_sel;
    logic [BgW-1:0][MapSelW-1:0]       bg_sel;
    logic [BaW-1:0][MapSelW-1:0]       ba_sel;
    logic [RowW-1:0][MapSelW-1:0]      row_sel;
    logic [ColLineW-1:0][MapSelW-1:0]  col_sel;
    logic [RowW-1:0]                   sc_xor;
    logic [BgW-1:0][RowW-1:0]          bg_xor;
    logic [BaW-1:0][RowW-1:0]          ba_xor;
  } cmb_map_cfg_t;

  typedef struct packed {
    cmb_timing_cfg_t                     tim;
    logic [NumCmdCodes-1:0][OccW-1:0]    occ;
    logic [MaxChannels-1:0][DelayW-1:0]  rd_lat;
    logic [MaxChannels-1:0][DelayW-1:0]  wr_dly;
    cmb_map_cfg_t                        map;
    logic [LineAddrW:0]                  capacity;
    logic [QueueIdxW:0]                  wq_high;
    logic [QueueIdxW:0]                  wq_low;
    logic [CapW-1:0]                     starve_cap;
    logic                                page_close;
    logic [PageTimeoutW-1:0]             page_timeout;
    logic [CapW-1:0]                     hit_cap;
    logic                                ref_enable;
    logic [RefIntervalW-1:0]             ref_interval;
    logic [RefDebtW-1:0]                 ref_postpone;
    logic [RefDebtW-1:0]                 ref_pullin;
    logic                                ref_same_bank;
    logic [RhCountW-1:0]                 rh_rfm_thresh;
    logic [RhCountW-1:0]                 rh_block_thresh;
    logic [RhCountW-1:0]                 rh_ref_dec;
    logic [RhCountW-1:0]                 rh_rfm_dec;
    logic                                rh_rfm_same_bank;
    logic [AgeW-1:0]                     arb_age_limit;
    logic [CapWindowW-1:0]               cap_window;
    logic [MaxPorts-1:0][CapLinesW-1:0]  cap_lines;
    logic                                scrub_enable;
    logic [ScrubIntervalW-1:0]           scrub_interval;
    logic [PdIdleW-1:0]                  pd_idle;
    logic [SrIdleW-1:0]                  sr_idle;
    logic [PowerTimW-1:0]                pd_min_tck;
    logic [PowerTimW-1:0]                sr_min_tck;
    logic [NumIrq-1:0]                   irq_enable;
    logic [CorrThreshW-1:0]              corr_threshold;
    logic                                traffic_enable;
  } cmb_cfg_t;

  // Command list entry. op is a cmb_cmd_e code or one of the list operations below.
  typedef struct packed {
    logic [SlotAddrW-1:0] addr;
    logic [ListWaitW-1:0] wait_cycles;
    logic [1:0]           sc_mask_high;
    logic                 rank;
    logic [BaW-1:0]       ba;
    logic [BgW-1:0]       bg;
    logic                 ap;
    logic [1:0]           sc_mask_low;
    logic [4:0]           op;
  } cmb_list_entry_t;

  localparam logic [4:0] ListOpDramResetLow = 5'd24;
  localparam logic [4:0] ListOpDramResetHigh = 5'd25;
  localparam logic [4:0] ListOpTrafficOn = 5'd26;
  localparam logic [4:0] ListOpEnd = 5'd31;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses on APB)
  // ---------------------------------------------------------------------------

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegListCtrl = 12'h00C;

  localparam logic [ApbAddrW-1:0] RegTimBase = 12'h040;  // one timing per word, cmb_timing_cfg_t order from rcd
  localparam int unsigned NumTimingRegs = 20;

  localparam logic [ApbAddrW-1:0] RegOcc0 = 12'h0A0;  // codes 0..7, 4 bits each
  localparam logic [ApbAddrW-1:0] RegOcc1 = 12'h0A4;  // codes 8..15
  localparam logic [ApbAddrW-1:0] RegOcc2 = 12'h0A8;  // code 16
  localparam logic [ApbAddrW-1:0] RegPhyDly = 12'h0B0;  // channel 0
  localparam logic [ApbAddrW-1:0] RegPhyDly1 = 12'h0B4;  // channel 1, two-channel build

  localparam logic [ApbAddrW-1:0] RegMapSel0 = 12'h100;  // sc, bg0, bg1, bg2
  localparam logic [ApbAddrW-1:0] RegMapSel1 = 12'h104;  // ba0, ba1
  localparam logic [ApbAddrW-1:0] RegMapCol0 = 12'h108;  // col0..col3
  localparam logic [ApbAddrW-1:0] RegMapCol1 = 12'h10C;  // col4..col6
  localparam logic [ApbAddrW-1:0] RegMapRow0 = 12'h110;  // row0..row3, then four per word to 12'h120
  localparam logic [ApbAddrW-1:0] RegXorSc = 12'h130;
  localparam logic [ApbAddrW-1:0] RegXorBg0 = 12'h134;
  localparam logic [ApbAddrW-1:0] RegXorBa0 = 12'h140;
  localparam logic [ApbAddrW-1:0] RegMapCh = 12'h148;  // two-channel build
  localparam logic [ApbAddrW-1:0] RegXorCh = 12'h14C;  // two-channel build
  localparam logic [ApbAddrW-1:0] RegCapacity = 12'h150;

  localparam logic [ApbAddrW-1:0] RegSched = 12'h160;
  localparam logic [ApbAddrW-1:0] RegPage = 12'h164;
  localparam logic [ApbAddrW-1:0] RegRefresh = 12'h170;
  localparam logic [ApbAddrW-1:0] RegRefInterval = 12'h174;
  localparam logic [ApbAddrW-1:0] RegRowHammer0 = 12'h178;  // RFM and blocking thresholds
  localparam logic [ApbAddrW-1:0] RegRowHammer1 = 12'h17C;  // REF and RFM decrements

  localparam logic [ApbAddrW-1:0] RegArbAge = 12'h180;
  localparam logic [ApbAddrW-1:0] RegCapWindow = 12'h184;
  localparam logic [ApbAddrW-1:0] RegCapLines = 12'h188;  // one byte per port, ports 0 to 3
  localparam logic [ApbAddrW-1:0] RegCapLines1 = 12'h18C;  // ports 4 to 7, two-channel build

  localparam logic [ApbAddrW-1:0] RegScrubCtrl = 12'h190;
  localparam logic [ApbAddrW-1:0] RegScrubAddr = 12'h194;
  localparam logic [ApbAddrW-1:0] RegScrubPass = 12'h198;

  localparam logic [ApbAddrW-1:0] RegPdIdle = 12'h1A0;
  localparam logic [ApbAddrW-1:0] RegSrIdle = 12'h1A4;
  localparam logic [ApbAddrW-1:0] RegPowerCmd = 12'h1A8;
  localparam logic [ApbAddrW-1:0] RegPowerTim = 12'h1B0;

  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h200;
  localparam logic [ApbAddrW-1:0] RegErrCountCorr = 12'h204;
  localparam logic [ApbAddrW-1:0] RegErrCountUncorr = 12'h208;
  localparam logic [ApbAddrW-1:0] RegErrCountPoison = 12'h20C;
  localparam logic [ApbAddrW-1:0] RegErrCountPhy = 12'h210;
  localparam logic [ApbAddrW-1:0] RegErrLog0 = 12'h214;
  localparam logic [ApbAddrW-1:0] RegErrLog1 = 12'h218;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h220;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h224;
  localparam logic [ApbAddrW-1:0] RegCorrThresh = 12'h228;

  localparam logic [ApbAddrW-1:0] RegListBase = 12'h800;  // 64 entries, two words each, to 12'h9FC

endpackage
