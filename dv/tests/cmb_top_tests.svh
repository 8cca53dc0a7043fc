// Top-level tests, one per +TEST name, included into the testbench top

// ---------------------------------------------------------------------------
// Test blocks
// ---------------------------------------------------------------------------

// Each test runs in an initial block of its own, because Verilator inlines every task a block
// calls, and one block calling every test made a function too large for gcc to compile.
// To add a test, write its task test_<name>, give it a CMB_TOP_TEST line (or its file's
// variant) at the end of its file, and add the name to TB_TESTS in mk/tb.mk.
bit test_known[string];
bit test_go = 1'b0;

// The tests' own random numbers, apart from those of the masters and the APB driver
cmb_rng test_rng;

`define CMB_TOP_TEST(name, run) \
  initial begin \
    test_known[name] = 1'b1; \
    wait (test_go); \
    if (test_name == name) begin \
      run; \
      finish_test(); \
    end \
  end

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------

task automatic wait_cycles(int unsigned n);
  repeat (n) @(posedge clk);
endtask

function void send(int p, cmb_axi_burst b);
  master[p].push(b);
  touch_lines(b);
endfunction

function bit all_idle();
  for (int p = 0; p < int'(NumPorts); p++) if (!master[p].idle()) return 1'b0;
  return 1'b1;
endfunction

task automatic drain(int unsigned max_cycles = 200_000);
  int unsigned waited;
  waited = 0;
  while (!all_idle()) begin
    @(posedge clk);
    waited++;
    if (waited > max_cycles) begin
      check(1'b0, $sformatf("traffic did not drain in %0d cycles (%0d reads, %0d writes open)",
                            max_cycles, sb.open_reads(), sb.open_writes()));
      return;
    end
  end
endtask

function void inject_symbol(longint unsigned line, int unsigned codeword, int unsigned position,
                            byte unsigned value);
  cmb_dram_addr_t a;
  a = cfg.map_line(line);
  dimm_inject_symbol(a.sc, a.bg, a.ba, a.row, a.col, codeword, position, value);
endfunction

function logic [639:0] peek(longint unsigned line);
  cmb_dram_addr_t a;
  a = cfg.map_line(line);
  return dimm_peek(a.sc, a.bg, a.ba, a.row, a.col);
endfunction

function void inject_device(int unsigned sc, int unsigned device, byte unsigned value, bit enable);
  dimm_inject_device(sc, device, value, enable);
endfunction

function int count_class(logic [639:0] word, cmb_cw_class_e what);
  int n;
  n = 0;
  for (int k = 0; k < 8; k++) if (cmb_tb_ecc::classify(Edge, word, k) == what) n++;
  return n;
endfunction

// Testbench cycle at which controller_reset last released rst_n. The controller's cycle 0
// holds the third falling edge after it, because the release passes a two-flop synchronizer.
longint reset_release_cycle = 0;

function longint ctrl_cycle(longint tb_cycle);
  return tb_cycle - reset_release_cycle - 3;
endfunction

// Reset from time zero, or in mid-operation: asserted between edges, released between edges
task automatic controller_reset(int unsigned cycles);
  #0.7;
  rst_n = 1'b0;
  if (env_ready) begin
    sb.controller_reset(apb.last_idle_read, cycle);
    apb.traffic_may_start = 1'b0;
    apb.list_running = 1'b0;
  end
  repeat (cycles) @(posedge clk);
  #0.7;
  rst_n = 1'b1;
  reset_release_cycle = cycle;
endtask

// Program the block, run the power-up list, then turn refresh on
task automatic bring_up(bit run_init_list = 1'b1);
  cmb_list_op_t list[$];
  apb.program_timing();
  apb.program_map();
  if (run_init_list) begin
    apb.init_list(list);
    apb.load_list(list);
    apb.start_list(1'b1);
    apb.wait_list_done();
  end
  enable_refresh();
endtask

task automatic enable_refresh();
  apb.program_refresh();
  if (cfg.ref_enable) dimm_param("REF_CHECK", 1);
endtask

task automatic recover();
  cmb_list_op_t list[$];
  apb.program_timing();
  apb.program_map();
  apb.recovery_list(list);
  apb.load_list(list);
  apb.start_list(1'b1);
  apb.wait_list_done();
  enable_refresh();
endtask

function cmb_axi_burst line_write(int p, longint unsigned line, bit [7:0] id = 0);
  cmb_axi_burst b;
  b = master[p].make(1'b1, line << 6, 2, 5, BURST_INCR, id);
  b.compute();
  master[p].fill_data(b, 0);
  return b;
endfunction

function cmb_axi_burst line_read(int p, longint unsigned line, bit [7:0] id = 0, int lines = 1);
  return master[p].make(1'b0, line << 6, 2 * lines, 5, BURST_INCR, id);
endfunction

// A partial write of the given bytes of one line
function cmb_axi_burst partial_write(int p, longint unsigned line, bit [63:0] bytes,
                                     bit [7:0] id = 0);
  cmb_axi_burst b;
  b = line_write(p, line, id);
  b.wstrb[0] = bytes[31:0];
  b.wstrb[1] = bytes[63:32];
  return b;
endfunction

function int unsigned sum_errors();
  return sb.errors + apb.errors + test_errors + mon_errors + dimm_violations();
endfunction

task automatic finish_test();
  int unsigned total;
  drain();
  wait_cycles(100);
  sb.final_check();
  total = sum_errors();
  $display("STATS %s: %0d read bursts, %0d write bursts, %0d R beats, %0d SLVERR lines, %0d DECERR lines, %0d DECERR B, %0d cycles, %0d APB accesses, DIMM violations %s, REFab %s, REFsb %s, RFMab %s, RFMsb %s",
           test_name, sb.n_rd_bursts, sb.n_wr_bursts, sb.n_r_beats, sb.n_slverr_lines,
           sb.n_decerr_lines, sb.n_decerr_b, cycle, apb.n_access, dimm_per_sc(-1),
           dimm_per_sc(CMD_REFAB), dimm_per_sc(CMD_REFSB), dimm_per_sc(CMD_RFMAB),
           dimm_per_sc(CMD_RFMSB));
  if (total == 0) begin
    $display("TEST PASSED %s", test_name);
    $finish;
  end else begin
    $display("TEST FAILED %s: %0d scoreboard, %0d APB, %0d directed, %0d PHY monitor, %0d DIMM", test_name,
             sb.errors, apb.errors, test_errors, mon_errors, dimm_violations());
    $fatal(1, "test failed");
  end
endtask

// Keep every port busy with random bursts
bit traffic_stop = 1'b0;

task automatic random_traffic(int unsigned bursts, int unsigned write_pct);
  int unsigned issued;
  int unsigned writes;
  issued = 0;
  writes = 0;
  while (issued < bursts && !traffic_stop) begin
    for (int p = 0; p < int'(NumPorts) && issued < bursts; p++) begin
      bit want_write;
      want_write = (writes * 100 < issued * write_pct) || (write_pct == 100);
      if (want_write && master[p].aw_q.size() < 2) begin
        send(p, master[p].random_burst(1'b1));
        issued++;
        writes++;
      end else if (!want_write && master[p].ar_q.size() < 2) begin
        send(p, master[p].random_burst(1'b0));
        issued++;
      end
    end
    @(posedge clk);
  end
endtask

// Refresh debt seen through STATUS never passes the programmed limit
bit status_stop = 1'b0;

task automatic poll_status();
  int unsigned st;
  int unsigned polls;
  status_stop = 1'b0;
  polls = 0;
  while (!status_stop) begin
    apb.read(RegStatus, st);
    polls++;
    check(st[11:8] <= cfg.ref_postpone && st[15:12] <= cfg.ref_postpone
          && (NumSc < 4 || (st[23:20] <= cfg.ref_postpone && st[27:24] <= cfg.ref_postpone)),
          $sformatf("STATUS 0x%08h shows refresh debt past %0d", st, cfg.ref_postpone));
    check(st[3:0] == 4'b1110, $sformatf("STATUS 0x%08h during traffic", st));
    wait_cycles(50);
  end
  $display("STATUS polled %0d times during traffic", polls);
endtask

function void backpressure(int unsigned gap_pct, int unsigned ready_pct);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].aw_gap_pct = gap_pct;
    master[p].w_gap_pct = gap_pct;
    master[p].ar_gap_pct = gap_pct;
    master[p].bready_pct = ready_pct;
    master[p].rready_pct = ready_pct;
  end
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// One write and one read per port, and a read of a line never written. Traffic is
// enabled through CTRL here, and the power-up list is checked on the PHY side.
task automatic test_smoke();
  cmb_list_op_t list[$];
  int unsigned st;
  cfg.set_reference_refresh();
  apb.program_timing();
  apb.program_map();
  apb.read_expect(RegStatus, 0, 32'h0000_000F);
  apb.init_list(list, 1'b0);
  apb.load_list(list);
  apb.start_list(1'b0);
  apb.wait_list_done();
  apb.read_expect(RegStatus, 32'h0000_0006, 32'h0000_000F);
  check(dram_reset_n === '1, "dram_reset_n not high after the power-up list");
  for (int s = 0; s < NumSc; s++) begin
    int unsigned mrw;
    int unsigned mpc;
    mrw = dimm_command_count(s, CMD_MRW);
    mpc = dimm_command_count(s, CMD_MPC);
    check(mrw == 3 && mpc == 2, $sformatf("sc%0d saw %0d MRW and %0d MPC, expected 3 and 2", s,
                                          mrw, mpc));
  end
  wait_cycles(20);
  apb.write(RegCtrl, 1);
  apb.read_expect(RegStatus, 32'h0000_000E, 32'h0000_000F);
  enable_refresh();
  for (int p = 0; p < int'(NumPorts); p++) send(p, line_write(p, 64'h100 + 2 * p, 8'(p)));
  drain();
  for (int p = 0; p < int'(NumPorts); p++) begin
    send(p, line_read(p, 64'h100 + 2 * p, 8'(p + 16)));
    send(p, line_read(p, 64'h4000 + 2 * p, 8'(p + 32)));
  end
  drain();
  check(sb.n_r_beats == 4 * NumPorts, $sformatf("%0d R beats, expected %0d", sb.n_r_beats,
                                                 4 * NumPorts));
endtask

// ID: edge flag, channels minus one, ports, version
function int unsigned reset_id();
  return 32'h0DD5_0100 | (NumPorts << 4) | ((Channels - 1) << 1) | Edge;
endfunction

// Register reset values, PSTRB, unmapped addresses
task automatic test_regs();
  int unsigned v;
  bit slverr;
  cmb_tb_cfg rst_cfg;
  rst_cfg = new(Edge, Channels);
  for (int i = 0; i < NumTimingRegs; i++)
  apb.read_expect(RegTimBase + 4 * i, cmb_tb_cfg::tim_reset[i], 32'h7FF);
  apb.read_expect(RegOcc0, rst_cfg.occ_word(0), '1);
  apb.read_expect(RegOcc1, rst_cfg.occ_word(1), '1);
  apb.read_expect(RegOcc2, rst_cfg.occ_word(2), 32'hF);
  apb.read_expect(RegPhyDly, 32'h0608, 32'h3F3F);
  apb.read_expect(RegMapSel0, rst_cfg.sel_word(rst_cfg.sc_sel, rst_cfg.bg_sel[0],
                                               rst_cfg.bg_sel[1], rst_cfg.bg_sel[2]),
                  32'h1F1F1F1F);
  apb.read_expect(RegMapSel1, rst_cfg.sel_word(rst_cfg.ba_sel[0], rst_cfg.ba_sel[1], 0, 0),
                  32'h1F1F);
  apb.read_expect(RegMapCol0, rst_cfg.sel_word(rst_cfg.col_sel[0], rst_cfg.col_sel[1],
                                               rst_cfg.col_sel[2], rst_cfg.col_sel[3]),
                  32'h1F1F1F1F);
  apb.read_expect(RegMapCol1, rst_cfg.sel_word(rst_cfg.col_sel[4], rst_cfg.col_sel[5],
                                               rst_cfg.col_sel[6], 0), 32'h1F1F1F);
  for (int i = 0; i < 4; i++)
  apb.read_expect(RegMapRow0 + 4 * i, rst_cfg.row_word(i), 32'h1F1F1F1F);
  apb.read_expect(RegMapRow0 + 16, rst_cfg.row_word(4), 32'h1F);
  apb.read_expect(RegXorSc, 0, 32'h1FFFF);
  for (int i = 0; i < BgW; i++) apb.read_expect(RegXorBg0 + 4 * i, 0, 32'h1FFFF);
  for (int i = 0; i < BaW; i++) apb.read_expect(RegXorBa0 + 4 * i, 0, 32'h1FFFF);
  apb.read_expect(RegCapacity, 32'(rst_cfg.capacity), (Channels > 1) ? '1 : 32'h7FFF_FFFF);
  apb.read_expect(RegId, reset_id(), '1);
  if (Channels > 1) begin
    apb.read_expect(RegPhyDly1, 32'h0608, 32'h3F3F);
    apb.read_expect(RegMapCh, rst_cfg.ch_sel, 32'h1F);
    apb.read_expect(RegXorCh, 0, 32'h1FFFF);
    apb.read_expect(RegCapLines1, 0, '1);
  end
  apb.read_expect(RegCtrl, 0, '1);
  apb.read_expect(RegStatus, 0, 32'hFFFF_FFEF);
  apb.read_expect(RegListCtrl, 0, '1);
  apb.read_expect(RegSched, Edge ? 32'h0020_040C : 32'h0020_0818, '1);
  apb.read_expect(RegPage, 32'h0008_0040, '1);
  apb.read_expect(RegRefresh, 32'h0000_0220, '1);
  apb.read_expect(RegRefInterval, 1300, '1);
  apb.read_expect(RegErrStatus, 0, '1);
  for (int i = 0; i < 4; i++) apb.read_expect(RegErrCountCorr + 4 * i, 0, '1);
  apb.read_expect(RegErrLog0, 0, '1);
  apb.read_expect(RegErrLog1, 0, '1);

  // Read-only registers ignore writes without an error
  apb.write(RegId, 32'h1234_5678);
  apb.write(RegStatus, 32'hFFFF_FFFF);
  apb.read_expect(RegId, reset_id(), '1);
  apb.read_expect(RegStatus, 0, 32'hFFFF_FFEF);

  // Command list window, whole words and single bytes
  apb.write(RegListBase + 8 * 5, 32'hA5A5_C3C3);
  apb.write(RegListBase + 8 * 5 + 4, 32'h0001_2345);
  apb.write(RegListBase + 8 * 5, 32'h0000_7E00, 4'b0010);
  apb.read_expect(RegListBase + 8 * 5, 32'hA5A5_7EC3, '1);
  apb.read_expect(RegListBase + 8 * 5 + 4, 32'h0001_2345, 32'h1FFFF);

  // Byte strobes, on tRFC all-bank, the widest timing field (11 bits)
  apb.write(RegTimBase + 4 * 13, 32'h0000_0555, 4'b0001);
  apb.read_expect(RegTimBase + 4 * 13, (787 & 32'h700) | 32'h55, 32'h7FF);
  apb.write(RegTimBase + 4 * 13, 32'h0000_0100, 4'b0010);
  apb.read_expect(RegTimBase + 4 * 13, 32'h155, 32'h7FF);
  apb.write(RegTimBase + 4 * 13, 787);

  // Read back of every timing field, each at its own width
  for (int i = 0; i < NumTimingRegs; i++) begin
    int unsigned width_mask;
    width_mask = (1 << timing_width(i)) - 1;
    v = test_rng.next() & width_mask;
    apb.write(RegTimBase + 4 * i, test_rng.next() & ~width_mask | v);
    apb.read_expect(RegTimBase + 4 * i, v, '1);
    apb.write(RegTimBase + 4 * i, cmb_tb_cfg::tim_reset[i]);
  end

  // Unmapped addresses complete with PSLVERR, read 0 and write nothing
  for (int i = 0; i < 5; i++) begin
    int unsigned addr;
    int unsigned rdata;
    addr = (i == 0) ? 12'h7F0 : (i == 1) ? 12'h3FC : (i == 2) ? 12'h5A4 : (i == 3) ? 12'h042 : 12'h021;
    apb.access(1'b1, addr, 32'hFFFF_FFFF, 4'hF, rdata, slverr);
    check(slverr, $sformatf("no PSLVERR on a write to unmapped 0x%03h", addr));
    apb.access(1'b0, addr, 0, 4'h0, rdata, slverr);
    check(slverr, $sformatf("no PSLVERR on a read of unmapped 0x%03h", addr));
    check(rdata == 0, $sformatf("unmapped 0x%03h reads 0x%08h", addr, rdata));
  end
  apb.read_expect(RegTimBase, 43, 32'h7FF);
endtask

// Thousands of random bursts of every shape with backpressure over a hashed map
task automatic test_random_mix();
  longint unsigned hot[$];
  cfg.set_hashed_map();
  cfg.set_reference_refresh();
  bring_up();
  for (int i = 0; i < 24; i++) hot.push_back({test_rng.next(), test_rng.next()} % 64'h4_0000);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].hot_line = hot;
    master[p].pct_hot = 30;
    master[p].addr_lo = 0;
    master[p].addr_hi = 64'h100_0000;
    master[p].pct_long = 8;
    master[p].pct_partial_strb = 30;
  end
  backpressure(20, 70);
  fork
    begin
      random_traffic(Edge ? 1200 : 2000, 50);
      status_stop = 1'b1;
    end
    poll_status();
  join
  drain();
  // Read back of the hot lines
  backpressure(0, 100);
  foreach (hot[i]) send(i % NumPorts, line_read(i % NumPorts, hot[i], 8'(i)));
  drain();
endtask

// Few hot lines shared by every port: partial writes, narrow bursts and few IDs,
// so reads and writes to one line meet constantly
task automatic test_random_hot();
  longint unsigned hot[$];
  longint unsigned base;
  cfg.set_hashed_map();
  cfg.set_reference_refresh();
  bring_up();
  base = 64'h1_2340;
  for (int i = 0; i < 4; i++) hot.push_back(base + i);
  hot.push_back(cfg.line_of(0, 3, 1, 17'h55, 9));
  hot.push_back(cfg.line_of(0, 3, 1, 17'h56, 9));
  hot.push_back(cfg.line_of(1, 3, 1, 17'h55, 9));
  hot.push_back(cfg.line_of(1, 6, 0, 17'h55, 9));
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].hot_line = hot;
    master[p].pct_hot = 85;
    master[p].addr_lo = base << 6;
    master[p].addr_hi = (base + 32) << 6;
    master[p].id_count = 3;
    master[p].pct_long = 2;
    master[p].pct_full_size = 30;
    master[p].pct_partial_strb = 50;
  end
  backpressure(30, 50);
  random_traffic(Edge ? 900 : 1500, 50);
  drain();
  backpressure(0, 100);
  foreach (hot[i]) send(i % NumPorts, line_read(i % NumPorts, hot[i], 8'(i)));
  drain();
endtask

// R and B held back hard on some ports while the others run freely, so return
// slots and write buffers fill up
task automatic test_backpressure();
  cfg.set_reference_refresh();
  bring_up();
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = 64'h40_0000;
    master[p].addr_hi = 64'h48_0000;
    master[p].pct_long = 15;
    master[p].aw_gap_pct = 0;
    master[p].ar_gap_pct = 0;
    master[p].w_gap_pct = 0;
    master[p].rready_pct = (p % 2 == 0) ? 3 : 100;
    master[p].bready_pct = (p % 2 == 0) ? 3 : 100;
  end
  random_traffic(Edge ? 300 : 500, 50);
  drain();
endtask

// The write queue reaches its high watermark while one port keeps a top-QoS read
// stream going. Both directions must keep completing.
task automatic test_watermark_qos();
  longint unsigned next_line;
  int unsigned reads_half;
  int unsigned writes_half;
  int unsigned reads_end;
  int unsigned writes_end;
  cfg.set_reference_refresh();
  bring_up();
  next_line = 64'h8_0000;
  for (int c = 0; c < 8000; c++) begin
    if (c == 4000) begin
      reads_half = sb.rd_done[0];
      writes_half = 0;
      for (int p = 1; p < int'(NumPorts); p++) writes_half += sb.b_count[p];
    end
    if (master[0].ar_q.size() < 2) begin
      cmb_axi_burst b;
      b = line_read(0, next_line, 8'h1, 2);
      b.qos = 4'hF;
      send(0, b);
      next_line += 2;
    end
    for (int p = 1; p < int'(NumPorts); p++)
    if (master[p].aw_q.size() < 4) begin
      cmb_axi_burst b;
      b = line_write(p, {test_rng.next(), test_rng.next()} % 64'h10_0000, 8'(p));
      b.qos = 4'h0;
      send(p, b);
    end
    @(posedge clk);
  end
  reads_end = sb.rd_done[0];
  writes_end = 0;
  for (int p = 1; p < int'(NumPorts); p++) writes_end += sb.b_count[p];
  $display("top-QoS read bursts done %0d then %0d, write bursts done %0d then %0d", reads_half,
           reads_end - reads_half, writes_half, writes_end - writes_half);
  $display("PERF watermark_qos_read_bursts_per_1k_cycles %0.1f",
           real'(reads_end - reads_half) / 4.0);
  $display("PERF watermark_qos_write_bursts_per_1k_cycles %0.1f",
           real'(writes_end - writes_half) / 4.0);
  check(reads_half > 0 && reads_end > reads_half, "top-QoS read stream stalled");
  check(writes_half > 0 && writes_end > writes_half, "writes starved");
  drain();
endtask

// Lines at and above CAPACITY: DECERR, dropped writes, in-range lines of a burst still written
task automatic test_out_of_range();
  longint unsigned cap;
  cap = 64'h1_0000;
  cfg.capacity = cap;
  sb.mem.capacity = cap;
  cfg.set_reference_refresh();
  bring_up();
  for (int p = 0; p < int'(NumPorts); p++) begin
    cmb_axi_burst b;
    longint unsigned start;
    start = ((cap - 1 - p) << 6);
    b = master[p].make(1'b1, start, 8, 5, BURST_INCR, 8'(p));
    send(p, b);
  end
  drain();
  for (int p = 0; p < int'(NumPorts); p++) begin
    send(p, master[p].make(1'b0, (cap - 1 - p) << 6, 8, 5, BURST_INCR, 8'(p)));
    send(p, master[p].make(1'b0, 64'hF_0000_0040 + 64 * p, 4, 4, BURST_INCR, 8'(p)));
    send(p, master[p].make(1'b1, 64'h8_0000_0000 + 64 * p, 2, 5, BURST_INCR, 8'(p)));
  end
  drain();
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].pct_oor = 40;
    master[p].addr_lo = (cap - 64'h100) << 6;
    master[p].addr_hi = cap << 6;
  end
  backpressure(10, 80);
  random_traffic(400, 50);
  drain();
  check(sb.n_decerr_b > 0 && sb.n_decerr_lines > 0, "no DECERR seen");
endtask

// Same-ID reads split over both subchannels, with the later line's data first
task automatic test_same_id_reverse();
  longint unsigned line_a;
  longint unsigned line_x;
  longint unsigned line_c;
  longint unsigned line_d;
  longint unsigned key_a;
  longint unsigned key_b;
  cfg.set_reference_refresh();
  bring_up();
  apb.write(RegPage, 32'h0000_FFFF, 4'b0011);

  // line_a (sc0) and line_a+1 (sc1) share bank group 1, bank 2, row 0x10, column 5.
  // Row 0x20 is opened in that sc0 bank first, so line_a needs PRE and ACT while
  // line_a+1 is a row hit on sc1 and returns first.
  line_a = cfg.line_of(0, 1, 2, 17'h10, 5);
  check(cfg.map_line(line_a + 1).sc == 1, "line_a+1 is not on sc1");
  line_x = cfg.line_of(0, 1, 2, 17'h20, 5);
  send(0, line_write(0, line_a));
  send(0, line_write(0, line_a + 1));
  drain();
  send(0, line_read(0, line_x, 8'h3));
  send(0, line_read(0, line_a + 1, 8'h4));
  drain();
  wait_cycles(20);
  send(0, line_read(0, line_a, 8'h7, 2));

  // Second shape: two bursts of one ID, the first a miss on sc0, the second a hit on sc1
  line_c = cfg.line_of(0, 2, 1, 17'h30, 9);
  line_d = cfg.line_of(1, 3, 0, 17'h40, 9);
  drain();
  send(0, line_read(0, cfg.line_of(0, 2, 1, 17'h31, 9), 8'h3));
  send(0, line_read(0, line_d, 8'h4));
  drain();
  wait_cycles(20);
  send(0, line_read(0, line_c, 8'h9));
  send(0, line_read(0, line_d, 8'h9));
  drain();

  key_a = cfg.line_key(line_a);
  key_b = cfg.line_key(line_a + 1);
  check(mon_rd_time.exists(key_a) && mon_rd_time.exists(key_b), "reads not seen on the PHY");
  if (mon_rd_time.exists(key_a) && mon_rd_time.exists(key_b)) begin
    $display("same-ID burst: sc1 RD at cycle %0d, sc0 RD at cycle %0d", mon_rd_time[key_b],
             mon_rd_time[key_a]);
    check(mon_rd_time[key_b] < mon_rd_time[key_a],
          "scenario not reached: the sc1 line was not read before the sc0 line");
  end
  key_a = cfg.line_key(line_c);
  key_b = cfg.line_key(line_d);
  if (mon_rd_time.exists(key_a) && mon_rd_time.exists(key_b)) begin
    $display("same-ID pair: sc1 RD at cycle %0d, sc0 RD at cycle %0d", mon_rd_time[key_b],
             mon_rd_time[key_a]);
    check(mon_rd_time[key_b] < mon_rd_time[key_a],
          "scenario not reached: the second burst's line was not read first");
  end
endtask

// Error status and counters, from the register reference
task automatic err_counts(output int unsigned status, output int unsigned counts[4]);
  apb.read(RegErrStatus, status);
  for (int i = 0; i < 4; i++) apb.read(RegErrCountCorr + 4 * i, counts[i]);
endtask

// Merge read uncorrectable: the line is written poisoned, stays poisoned through
// further partial writes, and a full write clears it
task automatic test_poison();
  longint unsigned line;
  logic [639:0] word;
  int unsigned status;
  int unsigned counts_before[4];
  int unsigned after_counts[4];
  cfg.set_reference_refresh();
  bring_up();
  line = cfg.line_of(0, 4, 1, 17'h123, 3);

  send(0, line_write(0, line));
  drain();
  send(0, line_read(0, line));
  drain();
  check(count_class(peek(line), CW_CLEAN) == 8, "full write not stored as eight clean codewords");

  // Two symbols of one codeword
  inject_symbol(line, 2, 3, 8'h5A);
  inject_symbol(line, 2, 7, 8'h33);
  sb.mem.line_bad[line] = 1'b1;
  err_counts(status, counts_before);
  send(0, line_read(0, line, 8'h1));
  drain();
  err_counts(status, after_counts);
  check(status[1], "ERR_STATUS.uncorrectable not set after an uncorrectable read");
  check(after_counts[1] > counts_before[1], "uncorrectable counter did not count");
  apb.write(RegErrStatus, 32'hF);
  apb.read_expect(RegErrStatus, 0, 32'hF);

  // Partial write merges onto the uncorrectable line
  send(0, partial_write(0, line, 64'h0000_0000_00FF_0F00, 8'h2));
  drain();
  send(0, line_read(0, line, 8'h3));
  drain();
  word = peek(line);
  check(count_class(word, CW_BAD) == 8,
        $sformatf("merge with an uncorrectable read left %0d of 8 codewords poisoned",
                  count_class(word, CW_BAD)));
  dimm_clear_faults();
  err_counts(status, counts_before);
  send(1 % NumPorts, line_read(1 % NumPorts, line, 8'h4));
  drain();
  err_counts(status, after_counts);
  check(status[2], "ERR_STATUS.poisoned not set by a read of a poisoned line");
  check(after_counts[2] > counts_before[2], "poison counter did not count");

  // Chain of partial writes onto the poisoned line, from two ports, back to back
  send(0, partial_write(0, line, 64'h0000_0000_0000_00F0, 8'h5));
  send(1 % NumPorts, partial_write(1 % NumPorts, line, 64'hFF00_0000_0000_0000, 8'h5));
  send(0, partial_write(0, line, 64'h0000_FFFF_0000_0000, 8'h5));
  drain();
  send(0, line_read(0, line, 8'h6));
  drain();
  check(count_class(peek(line), CW_BAD) == 8, "partial writes onto a poisoned line unpoisoned it");

  // Full write clears the poison
  send(0, line_write(0, line, 8'h7));
  drain();
  send(0, line_read(0, line, 8'h8));
  drain();
  check(count_class(peek(line), CW_CLEAN) == 8, "full write did not store clean codewords");
  check(sb.n_slverr_lines >= 3, $sformatf("only %0d SLVERR lines", sb.n_slverr_lines));
endtask

// A 64-byte WRAP write from offset 16 is two partial requests to its line, so it leaves
// a poisoned line poisoned, and only a full write clears it
function cmb_axi_burst wrap_write(longint unsigned line, bit [7:0] id);
  cmb_axi_burst b;
  b = master[0].make(1'b1, (line << 6) + 16, 4, 4, BURST_WRAP, id);
  b.compute();
  master[0].fill_data(b, 0);
  return b;
endfunction

task automatic test_wrap_poison();
  longint unsigned line;
  longint unsigned clean_line;
  int unsigned slverr_before;
  cfg.set_reference_refresh();
  bring_up();
  line = cfg.line_of(0, 4, 1, 17'h123, 3);
  clean_line = cfg.line_of(1, 2, 2, 17'h321, 5);

  // Poison the line. Writes are posted, so read the line back first, or the
  // full write could reach the DRAM after the injected symbols.
  send(0, line_write(0, line));
  drain();
  send(0, line_read(0, line));
  drain();
  inject_symbol(line, 2, 3, 8'h5A);
  inject_symbol(line, 2, 7, 8'h33);
  sb.mem.line_bad[line] = 1'b1;
  send(0, partial_write(0, line, 64'h0000_0000_00FF_0F00, 8'h1));
  drain();
  send(0, line_read(0, line, 8'h1));
  drain();
  check(count_class(peek(line), CW_BAD) == 8, "line not poisoned by a merge with a bad read");
  dimm_clear_faults();

  // Mid-line WRAP write covering every byte
  send(0, wrap_write(line, 8'h2));
  drain();
  slverr_before = sb.n_slverr_lines;
  send(0, line_read(0, line, 8'h3));
  drain();
  check(count_class(peek(line), CW_BAD) == 8, $sformatf(
        "mid-line WRAP write left %0d of 8 codewords poisoned", count_class(peek(line), CW_BAD)));
  check(sb.n_slverr_lines == slverr_before + 1, "read after the WRAP write was not SLVERR");

  // Aligned full write
  send(0, line_write(0, line, 8'h4));
  drain();
  slverr_before = sb.n_slverr_lines;
  send(0, line_read(0, line, 8'h5));
  drain();
  check(count_class(peek(line), CW_CLEAN) == 8, "full write did not store clean codewords");
  check(sb.n_slverr_lines == slverr_before, "read after the full write was SLVERR");

  // Same WRAP write on a clean line
  send(0, line_write(0, clean_line, 8'h6));
  drain();
  send(0, wrap_write(clean_line, 8'h7));
  drain();
  slverr_before = sb.n_slverr_lines;
  send(0, line_read(0, clean_line, 8'h8));
  drain();
  check(count_class(peek(clean_line), CW_CLEAN) == 8,
        "WRAP write on a clean line not stored clean");
  check(sb.n_slverr_lines == slverr_before,
        "read of the clean line after the WRAP write was SLVERR");
endtask

// Chains of partial writes to one line, one port and several, with reads in between
task automatic test_partial_chain();
  longint unsigned line;
  cfg.set_reference_refresh();
  bring_up();
  for (int round = 0; round < 6; round++) begin
    line = cfg.line_of(round % 2, round, round % 4, 17'h200 + round, round);
    send(0, line_write(0, line, 8'h1));
    for (int k = 0; k < 8; k++) begin
      int p;
      bit [63:0] bytes;
      p = (round < 3) ? 0 : k % NumPorts;
      bytes = {test_rng.next(), test_rng.next()};
      send(p, partial_write(p, line, bytes, 8'(k)));
      if (k % 3 == 2) send(p, line_read(p, line, 8'(k)));
    end
    // A FIXED write in which later beats override earlier ones
    begin
      cmb_axi_burst b;
      b = master[0].make(1'b1, (line << 6) + 8, 6, 3, BURST_FIXED, 8'h2);
      send(0, b);
    end
    drain();
    for (int p = 0; p < int'(NumPorts); p++) send(p, line_read(p, line, 8'h9));
    send(0, master[0].make(1'b0, (line << 6) + 8, 4, 3, BURST_FIXED, 8'h2));
    drain();
  end
endtask

// Single symbols corrected; a failed x4 device corrected (server), a failed x8 device detected (edge)
task automatic test_ecc();
  longint unsigned lines[$];
  int unsigned status;
  int unsigned counts_before[4];
  int unsigned after_counts[4];
  int unsigned log0;
  int unsigned log1;
  int unsigned slverr_before;
  longint unsigned merge_line;
  cmb_dram_addr_t a;
  cfg.set_reference_refresh();
  bring_up();
  for (int i = 0; i < 8; i++) lines.push_back(cfg.line_of(i % NumSc, i, i % 4, 17'h300 + i, 10 + i));
  foreach (lines[i]) send(0, line_write(0, lines[i]));
  drain();
  foreach (lines[i]) send(0, line_read(0, lines[i]));
  drain();
  apb.write(RegErrStatus, 32'hF);
  for (int i = 0; i < 4; i++) apb.write(RegErrCountCorr + 4 * i, 0);
  apb.write(RegErrLog0, 0);
  apb.read_expect(RegErrLog0, 0, 32'h8000_0000);

  // First corrected event alone, for the log: data symbol 4 is device 2 in both builds
  inject_symbol(lines[1], 0, 4, 8'h81);
  check(count_class(peek(lines[1]), CW_CORRECTABLE) == 1, "injected symbol is not a single error");
  send(1 % NumPorts, line_read(1 % NumPorts, lines[1], 8'h1));
  drain();
  a = cfg.map_line(lines[1]);
  apb.read(RegErrLog0, log0);
  apb.read(RegErrLog1, log1);
  check(log0 == (32'h8000_0000 | ((a.sc % 2) << 24) | (a.ch << 25) | (2 << 16) | (a.bg << 10) | (a.ba << 8) | a.col),
        $sformatf("ERR_LOG0 0x%08h after one corrected read of sc%0d bg%0d ba%0d col %0d device 2",
                  log0, a.sc, a.bg, a.ba, a.col));
  check(log1 == a.row, $sformatf("ERR_LOG1 0x%08h, expected row 0x%0h", log1, a.row));

  // One symbol in every codeword at eight different positions, and the check symbols. The
  // server's line check makes the first line uncorrectable, the edge build corrects it.
  for (int k = 0; k < 8; k++) inject_symbol(lines[0], k, (k + 3) % 10, 8'(8'h11 * (k + 1)));
  if (!Edge) sb.mem.line_bad[lines[0]] = 1'b1;
  inject_symbol(lines[2], 7, 0, 8'hFF);
  inject_symbol(lines[3], 3, 1, 8'h01);
  inject_symbol(lines[4], 5, 9, 8'h80);
  check(count_class(peek(lines[0]), CW_CORRECTABLE) == 8, "eight single errors not all correctable");
  for (int i = 2; i < 5; i++)
  check(count_class(peek(lines[i]), CW_CORRECTABLE) == 1, "injected symbol is not a single error");
  for (int i = 0; i < 5; i++) send(i % NumPorts, line_read(i % NumPorts, lines[i], 8'(i)));
  drain();
  err_counts(status, after_counts);
  check(status[0], "ERR_STATUS.corrected not set");
  if (Edge) begin
    check(after_counts[0] >= 5, $sformatf("corrected counter %0d after five corrected lines",
                                          after_counts[0]));
    check(status[1] == 0 && after_counts[1] == 0,
          "uncorrectable error reported for single-symbol errors");
  end else begin
    check(after_counts[0] >= 4, $sformatf("corrected counter %0d after four corrected lines",
                                          after_counts[0]));
    check(status[1] && after_counts[1] >= 1,
          "server: line corrected at eight positions not reported uncorrectable");
  end
  check(sb.n_slverr_lines == (Edge ? 0 : 1),
        $sformatf("%0d SLVERR lines after the single-symbol reads, expected %0d",
                  sb.n_slverr_lines, Edge ? 0 : 1));
  apb.write(RegErrStatus, 32'hF);

  // A partial write whose merge read is corrected stores clean codewords. The server merges
  // a line with one corrected codeword, because its eight-position line is uncorrectable.
  merge_line = Edge ? lines[0] : lines[2];
  send(0, partial_write(0, merge_line, 64'h00FF_0000_0000_FF00, 8'h3));
  drain();
  send(0, line_read(0, merge_line, 8'h3));
  drain();
  check(count_class(peek(merge_line), CW_CLEAN) == 8, "merge of a corrected line not stored clean");

  // Undo the flips still stored, so a failed device is the only error
  dimm_clear_faults();
  sb.mem.line_bad.delete(lines[0]);
  foreach (lines[i]) check(count_class(peek(lines[i]), CW_CLEAN) == 8, "line not clean after clear_faults");

  // One failed device in one line: the same position in every codeword is corrected in both
  // builds. Position 5 is data device 3 in the server build and DQ byte 3 in the edge build.
  for (int k = 0; k < 8; k++) inject_symbol(lines[5], k, 5, 8'(8'h5A ^ (8'h13 * k)));
  check(count_class(peek(lines[5]), CW_CORRECTABLE) == 8, "failed-device line not correctable");
  apb.write(RegErrLog0, 0);
  apb.write(RegErrStatus, 32'hF);
  slverr_before = sb.n_slverr_lines;
  send(2 % NumPorts, line_read(2 % NumPorts, lines[5], 8'h5));
  drain();
  a = cfg.map_line(lines[5]);
  apb.read(RegErrLog0, log0);
  apb.read(RegErrStatus, status);
  check(sb.n_slverr_lines == slverr_before, "failed-device line returned SLVERR");
  check(status[0] && status[1] == 0,
        $sformatf("ERR_STATUS 0x%0h after a failed-device line, expected corrected only", status));
  check(log0 == (32'h8000_0000 | ((a.sc % 2) << 24) | (a.ch << 25) | (3 << 16) | (a.bg << 10) | (a.ba << 8) | a.col),
        $sformatf("ERR_LOG0 0x%08h after the failed-device line on sc%0d bg%0d ba%0d col %0d, expected corrected device 3",
                  log0, a.sc, a.bg, a.ba, a.col));
  dimm_clear_faults();
  check(count_class(peek(lines[5]), CW_CLEAN) == 8, "failed-device line not clean after clear_faults");
  apb.write(RegErrStatus, 32'hF);
  slverr_before = sb.n_slverr_lines;

  // A whole failed device on each subchannel in turn
  for (int s = 0; s < NumSc; s++) begin
    int unsigned device;
    device = Edge ? 2 : 3 + 5 * (s % 2);
    inject_device(s, device, 8'hA5, 1'b1);
    sb.sc_slverr[s] = Edge;
    foreach (lines[i])
    if (cfg.map_line(lines[i]).sc == s) send(i % NumPorts, line_read(i % NumPorts, lines[i], 8'(i)));
    drain();
    // A partial write under the failed device merges a corrected line (server only)
    if (!Edge) begin
      send(0, partial_write(0, lines[s], 64'h0F0F_0000_0000_0000, 8'h6));
      drain();
      send(0, line_read(0, lines[s], 8'h6));
      drain();
    end
    inject_device(s, device, 8'h00, 1'b0);
    sb.sc_slverr[s] = 1'b0;
    foreach (lines[i])
    if (cfg.map_line(lines[i]).sc == s) send(i % NumPorts, line_read(i % NumPorts, lines[i], 8'(i)));
    drain();
  end
  err_counts(status, after_counts);
  if (Edge) check(status[1], "edge: failed x8 device not reported uncorrectable");
  else check(status[1] == 0, "server: failed x4 device reported uncorrectable");
  check(sb.n_slverr_lines - slverr_before == (Edge ? 8 : 0),
        $sformatf("%0d SLVERR lines under a failed device, expected %0d",
                  sb.n_slverr_lines - slverr_before, Edge ? 8 : 0));
endtask

// Both subchannels delivering to one port in one cycle
task automatic test_same_cycle_return();
  cfg.set_reference_refresh();
  bring_up();
  apb.write(RegPage, 32'h0000_FFFF, 4'b0011);
  for (int c = 0; c < 32; c++) begin
    send(0, line_write(0, cfg.line_of(0, 5, 2, 17'h77, c)));
    send(0, line_write(0, cfg.line_of(1, 5, 2, 17'h77, c)));
  end
  drain();
  mon_both_rdata = 0;
  for (int rep = 0; rep < 4; rep++)
  for (int c = 0; c < 32; c += 2) begin
    send(0, line_read(0, cfg.line_of(0, 5, 2, 17'h77, c), 8'(c), 2));
    send(0, line_read(0, cfg.line_of(0, 5, 2, 17'h77, c + 1), 8'(c + 1), 2));
  end
  drain();
  $display("cycles with read words on both subchannels: %0d", mon_both_rdata);
  check(mon_both_rdata > 0, "scenario not reached: no cycle with both subchannels returning");
endtask

// Single-line reads of distinct data from both subchannels, one pair at a time with the R
// channel empty, so the first line of each pair goes straight to R while the other subchannel
// returns beside it. The pairs are sent in both orders and a few cycles apart, and lone reads of
// subchannel 1 follow. The scoreboard checks every beat against the reference model.
task automatic test_bypass_return();
  localparam int unsigned Lines = 16;
  longint beats_before;
  longint both_before;
  int unsigned reads;
  cfg.set_reference_refresh();
  bring_up();
  for (int p = 0; p < int'(NumPorts); p++)
  for (int c = 0; c < int'(Lines); c++)
  for (int s = 0; s < NumSc; s++) send(p, line_write(p, cfg.line_of(s, (3 + p) % NumBg, 1, 17'h5A + p, c)));
  drain();
  beats_before = sb.n_r_beats;
  both_before = mon_both_rdata;
  reads = 0;

  // Pairs: sc0 then sc1, sc1 then sc0, with 0 to 3 cycles between them
  for (int p = 0; p < int'(NumPorts); p++)
  for (int c = 0; c < int'(Lines); c++) begin
    int unsigned first;
    first = c % 2;
    send(p, line_read(p, cfg.line_of(first, (3 + p) % NumBg, 1, 17'h5A + p, c), 8'(2 * c)));
    wait_cycles((c / 2) % 4);
    send(p, line_read(p, cfg.line_of(1 - first, (3 + p) % NumBg, 1, 17'h5A + p, c), 8'(2 * c + 1)));
    reads += 2;
    drain(20_000);
  end

  // Both ports at once, each with its own pair
  for (int c = 0; c < int'(Lines); c++) begin
    for (int p = 0; p < int'(NumPorts); p++) begin
      send(p, line_read(p, cfg.line_of(0, (3 + p) % NumBg, 1, 17'h5A + p, c), 8'h40));
      send(p, line_read(p, cfg.line_of(1, (3 + p) % NumBg, 1, 17'h5A + p, Lines - 1 - c), 8'h41));
      reads += 2;
    end
    drain(20_000);
  end

  // Subchannel 1 alone, after subchannel 0 returned a different line
  for (int c = 0; c < int'(Lines); c++) begin
    send(0, line_read(0, cfg.line_of(0, 3, 1, 17'h5A, c), 8'h50));
    drain(20_000);
    send(0, line_read(0, cfg.line_of(1, 3, 1, 17'h5A, Lines - 1 - c), 8'h51));
    drain(20_000);
    reads += 2;
  end
  $display("bypass_return: %0d reads, %0d R beats checked, %0d cycles with read words on both subchannels",
           reads, sb.n_r_beats - beats_before, mon_both_rdata - both_before);
  check(sb.n_r_beats - beats_before == 2 * reads, $sformatf("%0d R beats for %0d single-line reads",
                                                            sb.n_r_beats - beats_before, reads));
  check(mon_both_rdata - both_before > 0, "scenario not reached: no cycle with both subchannels returning");
endtask

// Write a block of lines and make it durable (IDLE read), then random traffic over it
task automatic durable_block(longint unsigned base, int unsigned count);
  for (int i = 0; i < int'(count); i++) send(i % NumPorts, line_write(i % NumPorts, base + i, 8'(i)));
  drain();
  apb.wait_idle();
endtask

task automatic read_block(longint unsigned base, int unsigned count);
  backpressure(0, 100);
  for (int i = 0; i < int'(count); i++) send(i % NumPorts, line_read(i % NumPorts, base + i, 8'(i)));
  drain();
endtask

// Reset alone in mid-traffic, APB in the first cycle after it, recovery, and an AXI
// access held valid so it goes through in the first cycle traffic is enabled
task automatic test_reset_traffic();
  int unsigned rdata;
  bit slverr;
  longint unsigned base;
  longint enabled_at;
  cfg.set_hashed_map();
  cfg.set_reference_refresh();
  bring_up();
  base = 64'h2000;
  durable_block(base, 64);

  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = base << 6;
    master[p].addr_hi = (base + 64) << 6;
  end
  backpressure(10, 80);
  fork
    random_traffic(100000, 50);
  join_none
  wait_cycles(1500 + test_rng.range(200));
  traffic_stop = 1'b1;
  @(posedge clk);
  traffic_stop = 1'b0;
  check(sb.open_reads() + sb.open_writes() > 0, "reset did not land in mid-traffic");

  // The device may owe up to M = 4 refreshes across a controller reset
  dimm_param("POSTPONE", 4);
  controller_reset(8);

  // First cycle after the release
  apb.access(1'b0, RegTimBase, 0, 4'h0, rdata, slverr);
  check(!slverr && rdata[10:0] == 43, $sformatf(
        "APB read in the first cycle after reset: 0x%08h slverr %0d", rdata, slverr));
  apb.access(1'b1, RegTimBase + 4 * 18, 21, 4'hF, rdata, slverr);
  apb.read_expect(RegTimBase + 4 * 18, 21, 32'h7FF);

  // Requests waiting with valid high before traffic is enabled
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].first_ar = -1;
    master[p].first_aw = -1;
    send(p, line_read(p, base + p, 8'h1));
    send(p, line_write(p, base + 32 + p, 8'h2));
  end
  recover();
  drain();
  for (int p = 0; p < int'(NumPorts); p++)
  check(master[p].first_ar >= 0 && master[p].first_aw >= 0, "held requests never accepted");
  $display("held requests accepted at cycles AR %0d AW %0d", master[0].first_ar,
           master[0].first_aw);

  random_traffic(600, 50);
  drain();
  read_block(base, 64);
  check(most_debt() <= 4,
        "refresh debt past the device limit across the reset");
endtask

// Reset while a long write burst is half through its W beats and a read burst is streaming
task automatic test_reset_midburst();
  longint unsigned base;
  cmb_axi_burst wb;
  int unsigned waited;
  cfg.set_reference_refresh();
  bring_up();
  base = 64'h8000;
  durable_block(base, 256);

  wb = master[0].make(1'b1, base << 6, 256, 5, BURST_INCR, 8'h5);
  master[0].w_gap_pct = 30;
  send(0, wb);
  send(NumPorts - 1, master[NumPorts-1].make(1'b0, (base + 128) << 6, 256, 5, BURST_INCR, 8'h6));
  waited = 0;
  while (wb.w_sent < 100 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(wb.w_sent >= 100 && wb.w_sent < 256, $sformatf("reset not mid-burst (%0d W beats)",
                                                       wb.w_sent));
  dimm_param("POSTPONE", 4);
  controller_reset(3);
  recover();
  read_block(base, 256);
  send(0, master[0].make(1'b1, base << 6, 64, 5, BURST_INCR, 8'h5));
  drain();
  read_block(base, 40);
endtask

// ---------------------------------------------------------------------------
// Performance: reported, never failing on the figure
// ---------------------------------------------------------------------------

localparam int unsigned PerfWarmup = 3000;
localparam int unsigned PerfWindow = 50_000;

// Reference conditions: same-bank refresh at the fine-granularity interval and patrol scrub
// on. Until the block has those registers the runs fall back to all-bank refresh without scrub,
// and say so. The scrub interval gives one pass a day over a 32 GiB channel (2^29 lines), and
// over the 2^31 lines of the two-channel build at a quarter of that interval. The edge build
// keeps the server interval. Every port uses one AxQOS, because the targets are for traffic of
// equal priority.
localparam int unsigned PerfScrubInterval = (Channels > 1) ? 13_400 : 53_600;
localparam int unsigned PerfScrubLinesLog2 = (Channels > 1) ? 31 : 29;
localparam int unsigned PerfQos = 0;

task automatic perf_setup();
  int unsigned rdata;
  bit scrub_missing;
  bit same_bank_missing;
  string mode;
  string scrub;
  cfg.ref_enable = 1'b0;
  bring_up();
  apb.access(1'b0, RegScrubCtrl, 0, 4'h0, rdata, scrub_missing);
  apb.write(RegRefresh, 32'h0000_0222);
  apb.read(RegRefresh, rdata);
  same_bank_missing = (rdata[1] == 1'b0);
  if (same_bank_missing) begin
    cfg.set_reference_refresh();
    enable_refresh();
  end else program_refresh_mode(1'b1, 650, 2, 2);
  if (!scrub_missing) apb.write(RegScrubCtrl, 1 | (PerfScrubInterval << 16));
  for (int p = 0; p < int'(NumMasters); p++) master[p].qos_fixed = PerfQos;
  mode = same_bank_missing ? "all-bank" : "same-bank";
  scrub = scrub_missing ? "off (no SCRUB_CTRL register)" :
      $sformatf("on, interval %0d (one pass a day over 2^%0d lines)", PerfScrubInterval,
                PerfScrubLinesLog2);
  $display("perf conditions: %s refresh every %0d cycles, patrol scrub %s, AxQOS %0d on every port",
           mode, cfg.ref_interval, scrub, PerfQos);
  if (!scrub_missing) $display("PERF scrub_interval_cycles %0d", PerfScrubInterval);
  apb.write(RegPage, 32'h0000_FFFF, 4'b0011);
  backpressure(0, 100);
  sb.max_reports = 10;
endtask

task automatic perf_report(string name, longint cas_before, longint rd_before, longint cycles);
  real util;
  util = 100.0 * real'(mon_cas_count - cas_before) / (real'(NumSc) * real'(cycles));
  $display("PERF %s_pct_of_peak %0.1f", name, util);
  if (Edge) $display("PERF %s_pct_of_ceiling %0.1f", name, 2.0 * util);
endtask

// kind 0 streaming reads, 1 random 64-byte reads, 2 random 2:1 read-write mix
task automatic perf_run(string name, int kind);
  longint unsigned next_line[MaxPorts];
  int unsigned mix_reads[MaxPorts];
  int unsigned mix_writes[MaxPorts];
  longint cas_before;
  longint rd_before;
  longint start;
  longint unsigned lines;
  perf_setup();
  lines = cfg.capacity;
  // Streams start two bank groups apart, so at equal rates they rarely meet in one bank
  for (int p = 0; p < int'(NumPorts); p++) begin
    next_line[p] = 64'h200 * p;
    mix_reads[p] = 0;
    mix_writes[p] = 0;
  end
  start = -1;
  for (int c = 0; c < int'(PerfWarmup + PerfWindow); c++) begin
    if (c == PerfWarmup) begin
      cas_before = mon_cas_count;
      rd_before = mon_rd_count;
      start = cycle;
    end
    for (int p = 0; p < int'(NumPorts); p++) begin
      case (kind)
        0:
        if (master[p].ar_q.size() < 2) begin
          send(p, master[p].make(1'b0, next_line[p] << 6, 16, 5, BURST_INCR, 8'(p)));
          next_line[p] += 8;
        end
        1:
        if (master[p].ar_q.size() < 2)
          send(p, line_read(p, {test_rng.next(), test_rng.next()} % lines, 8'(test_rng.range(15))));
        // Writes are issued at half the read count of the port, so the mix stays 2:1
        // although writes are answered much sooner than reads
        default: begin
          if (master[p].ar_q.size() < 2) begin
            send(p, line_read(p, {test_rng.next(), test_rng.next()} % lines, 8'(test_rng.range(15))));
            mix_reads[p]++;
          end
          if (master[p].aw_q.size() < 1 && 2 * mix_writes[p] < mix_reads[p]) begin
            send(p, line_write(p, {test_rng.next(), test_rng.next()} % lines, 8'(test_rng.range(15))));
            mix_writes[p]++;
          end
        end
      endcase
    end
    @(posedge clk);
  end
  perf_report(name, cas_before, rd_before, cycle - start);
endtask

// Idle page hit: AR handshake to first R beat, minus RD_LAT. A refresh between the
// opening read and the hit closes the row, so such a sample is not a page hit and is dropped.
task automatic test_perf_latency();
  longint worst;
  longint best;
  int hits;
  perf_setup();
  worst = 0;
  best = 1000;
  hits = 0;
  for (int i = 0; i < 12; i++) begin
    longint unsigned opener;
    longint unsigned hit;
    cmb_dram_addr_t a;
    cmb_axi_burst b;
    longint lat;
    longint opened;
    opener = cfg.line_of(i % 2, i % 8, 1, 17'h400 + i, 0);
    hit = cfg.line_of(i % 2, i % 8, 1, 17'h400 + i, 1 + i);
    a = cfg.map_line(hit);
    send(0, line_read(0, opener));
    drain();
    opened = mon_act_time[a.sc][{a.bg[2:0], a.ba[1:0]}];
    wait_cycles(40);
    b = line_read(0, hit);
    send(0, b);
    drain();
    lat = b.first_r_time - b.addr_time - longint'(cfg.rd_lat);
    $display("page-hit sample %0d: %0d cycles%s", i, lat,
             mon_act_time[a.sc][{a.bg[2:0], a.ba[1:0]}] != opened ? " (row reopened, dropped)" : "");
    if (mon_act_time[a.sc][{a.bg[2:0], a.ba[1:0]}] != opened) continue;
    hits++;
    if (lat > worst) worst = lat;
    if (lat < best) best = lat;
  end
  check(hits >= 6, $sformatf("only %0d of 12 latency samples were page hits", hits));
  $display("PERF idle_page_hit_latency_cycles %0d", worst);
  $display("PERF idle_page_hit_latency_best_cycles %0d", best);
endtask

`include "cmb_top_tests_sched.svh"
`include "cmb_top_tests_power.svh"
`include "cmb_top_tests_reset.svh"
`include "cmb_top_tests_dual.svh"
`include "cmb_top_tests_probe.svh"
`include "cmb_top_tests_reset_first.svh"
`include "cmb_top_tests_rfm.svh"
`include "cmb_top_tests_bounds.svh"

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------

initial begin
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  void'($value$plusargs("PROGRESS=%d", progress));
  tb_seed = seed;
  tb_addr_mask = (64'd1 << AddrW) - 1;
  test_rng = new(3);
  wait (vif_bound == NumMasters);
  cfg = new(Edge, Channels);
  sb = new(cfg);
  apb = new(u_apb, cfg);
  for (int p = 0; p < int'(NumMasters); p++) master[p] = new(vif[p], p, sb, cfg);
  case (test_name)
    "perf_stream", "perf_random", "perf_mix": cycle_budget = 120_000;
    "random_mix", "reset_traffic": cycle_budget = 150_000;
    default: cycle_budget = 60_000;
  endcase
  dimm_setup();
  env_ready = 1'b1;
  controller_reset(10);
  $display("TEST START %s seed %0d build %s", test_name, seed, BuildName);
  if ($test$plusargs("DEBUG")) $display("after reset at %0d", cycle);
  if (!test_known.exists(test_name)) begin
    $display("TEST FAILED %s: no such test", test_name);
    $fatal(1, "unknown test");
  end
  test_go = 1'b1;
end

`CMB_TOP_TEST("smoke", test_smoke())
`CMB_TOP_TEST("regs", test_regs())
`CMB_TOP_TEST("random_mix", test_random_mix())
`CMB_TOP_TEST("random_hot", test_random_hot())
`CMB_TOP_TEST("backpressure", test_backpressure())
`CMB_TOP_TEST("watermark_qos", test_watermark_qos())
`CMB_TOP_TEST("out_of_range", test_out_of_range())
`CMB_TOP_TEST("same_id_reverse", test_same_id_reverse())
`CMB_TOP_TEST("poison", test_poison())
`CMB_TOP_TEST("partial_chain", test_partial_chain())
`CMB_TOP_TEST("wrap_poison", test_wrap_poison())
`CMB_TOP_TEST("ecc", test_ecc())
`CMB_TOP_TEST("same_cycle_return", test_same_cycle_return())
`CMB_TOP_TEST("bypass_return", test_bypass_return())
`CMB_TOP_TEST("reset_traffic", test_reset_traffic())
`CMB_TOP_TEST("reset_midburst", test_reset_midburst())
`CMB_TOP_TEST("perf_stream", perf_run("stream_read", 0))
`CMB_TOP_TEST("perf_random", perf_run("random_read", 1))
`CMB_TOP_TEST("perf_mix", perf_run("mix_2to1", 2))
`CMB_TOP_TEST("perf_latency", test_perf_latency())
