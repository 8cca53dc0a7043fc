// APB4 requester, register programming and the command list

typedef struct {
  int unsigned     op;
  int unsigned     sc_mask;
  bit              ap;
  int unsigned     bg;
  int unsigned     ba;
  int unsigned     wait_cycles;
  int unsigned     addr;
} cmb_list_op_t;

class cmb_apb_driver;
  // Command list mask of every subchannel; load_list keeps the build's own
  localparam int unsigned AllSc = 15;

  virtual cmb_apb_if vif;
  cmb_tb_cfg         cfg;
  cmb_rng            rng;
  int unsigned       errors = 0;
  int unsigned       timeout = 2000;
  int unsigned       n_access = 0;

  // Set once a write that enables traffic has been issued (register or list start)
  bit                traffic_may_start = 1'b0;
  bit                list_running = 1'b0;
  // Set once patrol scrub has been enabled, so that the PHY monitor expects scrub traffic
  bit                scrub_seen = 1'b0;
  longint            last_idle_read = -1;
  // Testbench cycle of the last access cycle (PSEL, PENABLE and PREADY high)
  longint            access_cycle = -1;

  function new(virtual cmb_apb_if vif, cmb_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    rng = new(2);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  function void error(string msg);
    errors++;
    $display("[%0t] APB ERROR: %s", $time, msg);
  endfunction

  // One transfer, driven at falling edges and sampled just after them, clear of the
  // rising edge at which the design samples
  task access(bit write, int unsigned addr, int unsigned wdata, bit [3:0] strb,
              output int unsigned rdata, output bit slverr);
    int unsigned waited;
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = ApbAddrW'(addr);
    vif.pwdata = write ? wdata : rng.next();
    vif.pstrb = write ? strb : 4'b0000;
    vif.pprot = 3'(rng.range(7));
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waited = 0;
    forever begin
      #0.1;
      if (vif.pready === 1'b1) begin
        access_cycle = tb_now;
        break;
      end
      @(negedge vif.clk);
      waited++;
      if (waited > timeout) begin
        error($sformatf("no PREADY for 0x%03h after %0d cycles", addr, timeout));
        break;
      end
    end
    rdata = vif.prdata;
    slverr = vif.pslverr === 1'b1;
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    n_access++;
    if ($test$plusargs("APBTRACE"))
      $display("[%0t] APB %s 0x%03h data 0x%08h slverr %0d", $time, write ? "W" : "R", addr,
               write ? wdata : rdata, slverr);
  endtask

  task write(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hF);
    int unsigned rdata;
    bit slverr;
    access(1'b1, addr, data, strb, rdata, slverr);
    if (slverr) error($sformatf("PSLVERR on write of 0x%03h", addr));
    if (addr == RegCtrl && data[0] && strb[0]) traffic_may_start = 1'b1;
    if (addr == RegScrubCtrl && data[0] && strb[0]) scrub_seen = 1'b1;
  endtask

  task read(int unsigned addr, output int unsigned data);
    bit slverr;
    access(1'b0, addr, 0, 4'h0, data, slverr);
    if (slverr) error($sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  // Strings are kept out of task arguments, which the simulator's coroutines mishandle
  task read_expect(int unsigned addr, int unsigned expect_value, int unsigned mask = '1);
    int unsigned data;
    read(addr, data);
    if ((data & mask) != (expect_value & mask))
      error($sformatf("read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data,
                      expect_value, mask));
  endtask

  // Programming from the configuration
  task program_timing();
    for (int i = 0; i < NumTimingRegs; i++) write(RegTimBase + 4 * i, cfg.tim[i]);
    write(RegOcc0, cfg.occ_word(0));
    write(RegOcc1, cfg.occ_word(1));
    write(RegOcc2, cfg.occ_word(2));
    write(RegPhyDly, (cfg.rd_lat & 63) | ((cfg.wr_dly & 63) << 8));
    if (cfg.channels > 1) write(RegPhyDly1, (cfg.rd_lat1 & 63) | ((cfg.wr_dly1 & 63) << 8));
  endtask

  task program_map();
    write(RegMapSel0, cfg.sel_word(cfg.sc_sel, cfg.bg_sel[0], cfg.bg_sel[1], cfg.bg_sel[2]));
    write(RegMapSel1, cfg.sel_word(cfg.ba_sel[0], cfg.ba_sel[1], 0, 0));
    write(RegMapCol0, cfg.sel_word(cfg.col_sel[0], cfg.col_sel[1], cfg.col_sel[2],
                                   cfg.col_sel[3]));
    write(RegMapCol1, cfg.sel_word(cfg.col_sel[4], cfg.col_sel[5], cfg.col_sel[6], 0));
    for (int i = 0; i < 5; i++) write(RegMapRow0 + 4 * i, cfg.row_word(i));
    write(RegXorSc, cfg.sc_xor);
    for (int i = 0; i < BgW; i++) write(RegXorBg0 + 4 * i, cfg.bg_xor[i]);
    for (int i = 0; i < BaW; i++) write(RegXorBa0 + 4 * i, cfg.ba_xor[i]);
    if (cfg.channels > 1) begin
      write(RegMapCh, cfg.ch_sel);
      write(RegXorCh, cfg.ch_xor);
    end
    write(RegCapacity, 32'(cfg.capacity));
  endtask

  task program_refresh();
    write(RegRefInterval, cfg.ref_interval);
    write(RegRefresh, (cfg.ref_enable ? 1 : 0) | ((cfg.ref_postpone & 15) << 4)
          | ((cfg.ref_pullin & 15) << 8));
  endtask

  // Command list
  static function cmb_list_op_t op(int unsigned code, int unsigned sc_mask = AllSc,
                                   int unsigned wait_cycles = 0, int unsigned addr = 0);
    cmb_list_op_t e;
    e.op = code;
    e.sc_mask = sc_mask;
    e.ap = 1'b0;
    e.bg = 0;
    e.ba = 0;
    e.wait_cycles = wait_cycles;
    e.addr = addr;
    return e;
  endfunction

  // The subchannel mask is {sc_mask_high, sc_mask_low}, with the high half in the bits the
  // single-channel builds keep reserved
  function int unsigned list_word0(cmb_list_op_t e);
    int unsigned mask;
    mask = e.sc_mask & cfg.all_sc();
    return (e.op & 31) | ((mask & 3) << 5) | (e.ap << 7) | ((e.bg & 7) << 8) | ((e.ba & 3) << 11)
        | (((mask >> 2) & 3) << 14) | ((e.wait_cycles & 16'hFFFF) << 16);
  endfunction

  task load_list(cmb_list_op_t list[$]);
    if (list.size() > ListEntries) error("command list longer than 64 entries");
    foreach (list[i]) begin
      int unsigned w0;
      w0 = list_word0(list[i]);
      write(RegListBase + 8 * i, w0);
      write(RegListBase + 8 * i + 4, list[i].addr & 17'h1FFFF);
    end
  endtask

  task start_list(bit enables_traffic);
    list_running = 1'b1;
    if (enables_traffic) traffic_may_start = 1'b1;
    write(RegListCtrl, 1);
  endtask

  task wait_list_done(int unsigned max_polls = 4000);
    int unsigned st;
    for (int i = 0; i < int'(max_polls); i++) begin
      read(RegStatus, st);
      if (st[1] && !st[0]) begin
        list_running = 1'b0;
        return;
      end
    end
    error("command list did not finish");
  endtask

  // Idle poll; the time of the last idle read bounds what a reset may lose
  task wait_idle(int unsigned max_polls = 20000);
    int unsigned st;
    for (int i = 0; i < int'(max_polls); i++) begin
      read(RegStatus, st);
      if (st[4]) begin
        last_idle_read = tb_now;
        return;
      end
    end
    error("controller never idle");
  endtask

  // Power-up list: DRAM reset pulse, mode registers, ZQ calibration, traffic on
  function void init_list(ref cmb_list_op_t list[$], input bit traffic_on = 1'b1);
    list.delete();
    list.push_back(op(ListOpDramResetLow, 0, 20));
    list.push_back(op(ListOpDramResetHigh, 0, 60));
    list.push_back(op(CMD_MRW, AllSc, 4, 16'h0000 | 8'h08));  // MR0 burst length and CL
    list.push_back(op(CMD_MRW, AllSc, 4, 16'h0200 | 8'h20));  // MR2
    list.push_back(op(CMD_MRW, AllSc, 4, 16'h0800 | 8'h00));  // MR8 preambles
    list.push_back(op(CMD_MPC, AllSc, 60, 8'h05));  // ZQCAL start
    list.push_back(op(CMD_MPC, AllSc, 8, 8'h04));  // ZQCAL latch
    list.push_back(op(20, AllSc, 4));  // reserved, a NOP
    if (traffic_on) list.push_back(op(ListOpTrafficOn, 0, 0));
    list.push_back(op(ListOpEnd, 0, 0));
  endfunction

  // Recovery after a controller reset the DIMM did not see
  function void recovery_list(ref cmb_list_op_t list[$]);
    int unsigned rfc_cycles;
    int unsigned xs_cycles;
    rfc_cycles = (cfg.tim[13] + 7) / 8 + 1;
    xs_cycles = (cfg.tim[17] + 7) / 8 + 1;
    list.delete();

    // Commands sent just before the reset may still owe tXS or tRFC_ab
    list.push_back(op(0, 0, (xs_cycles > rfc_cycles) ? xs_cycles : rfc_cycles));
    list.push_back(op(ListOpDramResetHigh, 0, 0));
    list.push_back(op(CMD_SRX, AllSc, 0));
    list.push_back(op(CMD_PDX, AllSc, xs_cycles));
    list.push_back(op(0, 0, rfc_cycles));
    list.push_back(op(CMD_PREA, AllSc, 0));
    for (int i = 0; i < int'(cfg.ref_postpone); i++) list.push_back(op(CMD_REFAB, AllSc, rfc_cycles));
    list.push_back(op(ListOpTrafficOn, 0, 0));
    list.push_back(op(ListOpEnd, 0, 0));
  endfunction
endclass
