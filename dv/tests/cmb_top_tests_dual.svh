// Top-level tests of the two-channel build, included into the testbench top

// ---------------------------------------------------------------------------
// Command list with four-bit masks
// ---------------------------------------------------------------------------

localparam int unsigned DualSc = 4;
localparam longint unsigned DualLines = 64'd1 << 31;

// One list entry with the four-bit subchannel mask: subchannels 1:0 in word 0 bits 6:5 and
// subchannels 3:2 in bits 15:14
typedef struct {
  int unsigned op;
  int unsigned mask;
  int unsigned wait_cycles;
  int unsigned addr;
} dual_entry_t;

function automatic dual_entry_t dual_op(int unsigned op, int unsigned mask,
                                        int unsigned wait_cycles = 0, int unsigned addr = 0);
  dual_entry_t e;
  e.op = op;
  e.mask = mask;
  e.wait_cycles = wait_cycles;
  e.addr = addr;
  return e;
endfunction

task automatic dual_load_list(dual_entry_t list[$]);
  foreach (list[i]) begin
    int unsigned w0;
    w0 = (list[i].op & 31) | ((list[i].mask & 3) << 5) | (((list[i].mask >> 2) & 3) << 14)
        | ((list[i].wait_cycles & 16'hFFFF) << 16);
    apb.write(RegListBase + 8 * i, w0);
    apb.write(RegListBase + 8 * i + 4, list[i].addr & 17'h1FFFF);
  end
endtask

task automatic dual_run_list(dual_entry_t list[$], bit enables_traffic);
  dual_load_list(list);
  apb.start_list(enables_traffic);
  apb.wait_list_done();
endtask

// Power-up list on all four subchannels, both DRAM reset pins together
function automatic void dual_init_list(ref dual_entry_t list[$]);
  list.delete();
  list.push_back(dual_op(ListOpDramResetLow, 0, 20));
  list.push_back(dual_op(ListOpDramResetHigh, 0, 60));
  list.push_back(dual_op(CMD_PREA, 15, (cfg.tim[1] + 7) / 8 + 1));
  list.push_back(dual_op(CMD_MRW, 15, 4, 16'h0008));
  list.push_back(dual_op(CMD_MRW, 15, 4, 16'h0220));
  list.push_back(dual_op(CMD_MRW, 15, 4, 16'h0800));
  list.push_back(dual_op(CMD_MPC, 15, 60, 8'h05));
  list.push_back(dual_op(CMD_MPC, 15, 8, 8'h04));
  list.push_back(dual_op(ListOpTrafficOn, 0, 0));
  list.push_back(dual_op(ListOpEnd, 0, 0));
endfunction

// Recovery after a controller reset, every command to all four subchannels
function automatic void dual_recovery_list(ref dual_entry_t list[$]);
  int unsigned rfc_cycles;
  int unsigned xs_cycles;
  rfc_cycles = (cfg.tim[13] + 7) / 8 + 1;
  xs_cycles = (cfg.tim[17] + 7) / 8 + 1;
  list.delete();
  list.push_back(dual_op(0, 0, (xs_cycles > rfc_cycles) ? xs_cycles : rfc_cycles));
  list.push_back(dual_op(CMD_SRX, 15, 0));
  list.push_back(dual_op(CMD_PDX, 15, xs_cycles));
  list.push_back(dual_op(CMD_PREA, 15, 0));
  for (int i = 0; i < int'(cfg.ref_postpone); i++)
    list.push_back(dual_op(CMD_REFAB, 15, rfc_cycles));
  list.push_back(dual_op(ListOpTrafficOn, 0, 0));
  list.push_back(dual_op(ListOpEnd, 0, 0));
endfunction

// A list that only waits, so that every scheduler is held while the ports take requests
function automatic void dual_hold_list(ref dual_entry_t list[$], input int unsigned cycles);
  list.delete();
  list.push_back(dual_op(0, 0, cycles));
  list.push_back(dual_op(ListOpEnd, 0, 0));
endfunction

// ---------------------------------------------------------------------------
// Address map of the two-channel build, computed here from the programmed selects
// ---------------------------------------------------------------------------

typedef struct {
  int unsigned s;
  int unsigned bg;
  int unsigned ba;
  int unsigned row;
  int unsigned col;
} dual_loc_t;

// Select 31 gives zero, and line bit 30 exists in this build
function automatic bit dual_pick(longint unsigned line, int unsigned sel);
  return (sel < 31) ? line[sel] : 1'b0;
endfunction

function automatic dual_loc_t dual_loc(longint unsigned line);
  dual_loc_t a;
  bit [RowW-1:0] row;
  bit [ColLineW-1:0] col;
  bit [BgW-1:0] bg;
  bit [BaW-1:0] ba;
  bit sc;
  bit ch;
  for (int i = 0; i < RowW; i++) row[i] = dual_pick(line, cfg.row_sel[i]);
  for (int i = 0; i < ColLineW; i++) col[i] = dual_pick(line, cfg.col_sel[i]);
  for (int i = 0; i < BgW; i++) bg[i] = dual_pick(line, cfg.bg_sel[i]) ^ (^(row & RowW'(cfg.bg_xor[i])));
  for (int i = 0; i < BaW; i++) ba[i] = dual_pick(line, cfg.ba_sel[i]) ^ (^(row & RowW'(cfg.ba_xor[i])));
  sc = dual_pick(line, cfg.sc_sel) ^ (^(row & RowW'(cfg.sc_xor)));
  ch = dual_pick(line, cfg.ch_sel) ^ (^(row & RowW'(cfg.ch_xor)));
  a.s = 2 * ch + sc;
  a.bg = bg;
  a.ba = ba;
  a.row = row;
  a.col = col;
  return a;
endfunction

function automatic longint unsigned dual_key(longint unsigned line);
  dual_loc_t a;
  a = dual_loc(line);
  return cmb_tb_cfg::dram_key(a.s, a.bg, a.ba, a.row, a.col);
endfunction

// The line at a DRAM location, for a map whose selects each name their own line bit
function automatic longint unsigned dual_line_of(int unsigned s, int unsigned bg, int unsigned ba,
                                                 int unsigned row, int unsigned col);
  longint unsigned line;
  bit [RowW-1:0] r;
  bit [ColLineW-1:0] c;
  bit [BgW-1:0] g;
  bit [BaW-1:0] b;
  dual_loc_t check_loc;
  line = 0;
  r = RowW'(row);
  c = ColLineW'(col);
  g = BgW'(bg);
  b = BaW'(ba);
  for (int i = 0; i < RowW; i++) if (cfg.row_sel[i] < 31) line[cfg.row_sel[i]] = r[i];
  for (int i = 0; i < ColLineW; i++) if (cfg.col_sel[i] < 31) line[cfg.col_sel[i]] = c[i];
  for (int i = 0; i < BgW; i++)
    if (cfg.bg_sel[i] < 31) line[cfg.bg_sel[i]] = g[i] ^ (^(r & RowW'(cfg.bg_xor[i])));
  for (int i = 0; i < BaW; i++)
    if (cfg.ba_sel[i] < 31) line[cfg.ba_sel[i]] = b[i] ^ (^(r & RowW'(cfg.ba_xor[i])));
  if (cfg.sc_sel < 31) line[cfg.sc_sel] = s[0] ^ (^(r & RowW'(cfg.sc_xor)));
  if (cfg.ch_sel < 31) line[cfg.ch_sel] = s[1] ^ (^(r & RowW'(cfg.ch_xor)));
  check_loc = dual_loc(line);
  if (check_loc.s != s || check_loc.bg != bg || check_loc.ba != ba || check_loc.row != row
      || check_loc.col != col)
    $fatal(1, "dual_line_of: no line maps to s%0d bg%0d ba%0d row 0x%0h col %0d", s, bg, ba, row,
           col);
  return line;
endfunction

// Reset map of the two-channel build: SC 0, CH 1, COL 2..8, BG 9..11, BA 12..13, ROW 14..30
function automatic void dual_reset_map();
  cfg.sc_sel = 0;
  cfg.ch_sel = 1;
  for (int i = 0; i < ColLineW; i++) cfg.col_sel[i] = 2 + i;
  for (int i = 0; i < BgW; i++) cfg.bg_sel[i] = 9 + i;
  for (int i = 0; i < BaW; i++) cfg.ba_sel[i] = 12 + i;
  for (int i = 0; i < RowW; i++) cfg.row_sel[i] = 14 + i;
  cfg.sc_xor = 0;
  cfg.ch_xor = 0;
  foreach (cfg.bg_xor[i]) cfg.bg_xor[i] = 0;
  foreach (cfg.ba_xor[i]) cfg.ba_xor[i] = 0;
  cfg.capacity = DualLines;
  sb.mem.capacity = DualLines;
endfunction

// A random permutation of the 31 line bits over every field, each hash a random nonzero mask
function automatic void dual_hashed_map();
  int unsigned bits[$];
  for (int i = 0; i < 31; i++) bits.push_back(i);
  for (int i = 30; i > 0; i--) begin
    int unsigned j;
    int unsigned held;
    j = test_rng.range(i);
    held = bits[i];
    bits[i] = bits[j];
    bits[j] = held;
  end
  cfg.sc_sel = bits.pop_front();
  cfg.ch_sel = bits.pop_front();
  for (int i = 0; i < ColLineW; i++) cfg.col_sel[i] = bits.pop_front();
  for (int i = 0; i < BgW; i++) cfg.bg_sel[i] = bits.pop_front();
  for (int i = 0; i < BaW; i++) cfg.ba_sel[i] = bits.pop_front();
  for (int i = 0; i < RowW; i++) cfg.row_sel[i] = bits.pop_front();
  cfg.sc_xor = (test_rng.next() & 17'h1FFFF) | 17'h0_0100;
  cfg.ch_xor = (test_rng.next() & 17'h1FFFF) | 17'h1_0002;
  foreach (cfg.bg_xor[i]) cfg.bg_xor[i] = test_rng.next() & 17'h1FFFF;
  foreach (cfg.ba_xor[i]) cfg.ba_xor[i] = test_rng.next() & 17'h1FFFF;
  cfg.capacity = DualLines;
  sb.mem.capacity = DualLines;
endfunction

// A map write with traffic off. A refresh is subchannel work and clears STATUS.IDLE, so the
// write can be refused while one runs; firmware then waits for IDLE and writes again.
int unsigned dual_map_retries = 0;

task automatic dual_map_write(int unsigned addr, int unsigned data);
  int unsigned rdata;
  bit slverr;
  for (int attempt = 0; attempt < 20; attempt++) begin
    apb.access(1'b1, addr, data, 4'hF, rdata, slverr);
    if (!slverr) return;
    dual_map_retries++;
    apb.read(RegStatus, rdata);
    $display("map write of 0x%0h to 0x%03h refused with STATUS 0x%08h, written again once idle",
             data, addr, rdata);
    apb.wait_idle();
  end
  check(1'b0, $sformatf("map write to 0x%03h refused 20 times with traffic off", addr));
endtask

// Every map register from the configuration, the channel select and hash included
task automatic dual_program_map();
  dual_map_write(RegMapSel0, cfg.sel_word(cfg.sc_sel, cfg.bg_sel[0], cfg.bg_sel[1],
                                          cfg.bg_sel[2]));
  dual_map_write(RegMapSel1, cfg.sel_word(cfg.ba_sel[0], cfg.ba_sel[1], 0, 0));
  dual_map_write(RegMapCol0, cfg.sel_word(cfg.col_sel[0], cfg.col_sel[1], cfg.col_sel[2],
                                          cfg.col_sel[3]));
  dual_map_write(RegMapCol1, cfg.sel_word(cfg.col_sel[4], cfg.col_sel[5], cfg.col_sel[6], 0));
  for (int i = 0; i < 5; i++) dual_map_write(RegMapRow0 + 4 * i, cfg.row_word(i));
  dual_map_write(RegXorSc, cfg.sc_xor);
  for (int i = 0; i < BgW; i++) dual_map_write(RegXorBg0 + 4 * i, cfg.bg_xor[i]);
  for (int i = 0; i < BaW; i++) dual_map_write(RegXorBa0 + 4 * i, cfg.ba_xor[i]);
  dual_map_write(RegMapCh, cfg.ch_sel);
  dual_map_write(RegXorCh, cfg.ch_xor);
  dual_map_write(RegCapacity, 32'(cfg.capacity));
endtask

// The test's map and the testbench's own map must agree on every line the test uses
function automatic void dual_check_maps(longint unsigned lines[$]);
  int unsigned bad;
  bad = 0;
  foreach (lines[i])
    if (dual_key(lines[i]) != cfg.line_key(lines[i])) begin
      bad++;
      if (bad <= 4)
        check(1'b0, $sformatf("line 0x%0h: the test maps it to key 0x%0h, the testbench to 0x%0h",
                              lines[i], dual_key(lines[i]), cfg.line_key(lines[i])));
    end
endfunction

// Stored word of a line, at the location the test's map gives
function automatic logic [639:0] dual_peek(longint unsigned line);
  dual_loc_t a;
  a = dual_loc(line);
  return dimm_peek(a.s, a.bg, a.ba, a.row, a.col);
endfunction

// ---------------------------------------------------------------------------
// Slot and pin watch
// ---------------------------------------------------------------------------

longint            dual_now = 0;
logic   [RowW-1:0] dual_row           [MaxSc][NumBanks];
int unsigned       dual_wr_count      [longint unsigned];
int unsigned       dual_rd_count      [longint unsigned];
longint            dual_wr_last       [longint unsigned];
longint            dual_rd_last       [longint unsigned];
longint            dual_wr_total = 0;
longint            dual_rd_total = 0;
longint            dual_sc_wr         [MaxSc];
longint            dual_sc_rd         [MaxSc];
int unsigned       dual_rdata_four = 0;
longint            dual_list_cmds     [MaxSc][$];
logic   [     1:0] dual_pins_prev = 2'b00;
logic   [     1:0] dual_pins_seen     [$];
bit                dual_pins_on = 1'b0;
longint            dual_power_cmd     [MaxSc][$];

// Reads of the capped port's lines, as subchannel (bits 63:56) and cycle
bit                dual_cap_key       [longint unsigned];
longint            dual_cap_times     [$];

// Cycles of the REF and RFM commands of each subchannel
longint            dual_maint_times   [MaxSc][$];

function automatic void dual_watch_clear();
  dual_wr_count.delete();
  dual_rd_count.delete();
  dual_wr_last.delete();
  dual_rd_last.delete();
  dual_wr_total = 0;
  dual_rd_total = 0;
  dual_rdata_four = 0;
  for (int s = 0; s < MaxSc; s++) begin
    dual_sc_wr[s] = 0;
    dual_sc_rd[s] = 0;
    dual_list_cmds[s].delete();
    dual_power_cmd[s].delete();
    dual_maint_times[s].delete();
  end
  dual_cap_times.delete();
endfunction

always @(negedge clk) begin
  logic [1:0] pins;
  int unsigned returning;
  dual_now++;
  returning = 0;
  for (int s = 0; s < NumSc; s++) begin
    if (phy_rddata_valid[s] === 1'b1) returning++;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      slot = phy_slot[s][k];
      if (slot.valid !== 1'b1 || !rst_n) continue;
      case (slot.cmd)
        CMD_ACT: dual_row[s][{slot.bg, slot.ba}] = slot.addr;
        CMD_RD, CMD_WR: begin
          longint unsigned key;
          key = cmb_tb_cfg::dram_key(s, slot.bg, slot.ba, dual_row[s][{slot.bg, slot.ba}],
                                     slot.addr[10:4]);
          if (slot.cmd == CMD_WR) begin
            dual_wr_count[key] = dual_wr_count.exists(key) ? dual_wr_count[key] + 1 : 1;
            dual_wr_last[key] = dual_now;
            dual_wr_total++;
            dual_sc_wr[s]++;
          end else begin
            dual_rd_count[key] = dual_rd_count.exists(key) ? dual_rd_count[key] + 1 : 1;
            dual_rd_last[key] = dual_now;
            dual_rd_total++;
            dual_sc_rd[s]++;
            if (dual_cap_key.exists(key)) dual_cap_times.push_back((longint'(s) << 56) | dual_now);
          end
        end
        CMD_MRW, CMD_MPC:
        dual_list_cmds[s].push_back((longint'(slot.cmd) << 32) | longint'(slot.addr));
        CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX:
        dual_power_cmd[s].push_back((longint'(slot.cmd) << 48) | dual_now);
        CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB: dual_maint_times[s].push_back(dual_now);
        default: ;
      endcase
    end
  end
  if (returning == DualSc) dual_rdata_four++;
  pins = 2'(dram_reset_n);
  if (dual_pins_on && pins !== dual_pins_prev) dual_pins_seen.push_back(pins);
  dual_pins_prev = pins;
end

// Power commands of one kind on subchannel s since cycle from
function automatic int unsigned dual_power_count(int unsigned s, int unsigned code, longint from);
  int unsigned n;
  n = 0;
  for (int i = 0; i < dual_power_cmd[s].size(); i++)
    if (dual_power_cmd[s][i] >> 48 == code && (dual_power_cmd[s][i] & 48'hFFFF_FFFF_FFFF) >= from)
      n++;
  return n;
endfunction

// Cycle of the first power command of one kind on subchannel s since cycle from, or -1
function automatic longint dual_power_first(int unsigned s, int unsigned code, longint from);
  for (int i = 0; i < dual_power_cmd[s].size(); i++)
    if (dual_power_cmd[s][i] >> 48 == code && (dual_power_cmd[s][i] & 48'hFFFF_FFFF_FFFF) >= from)
      return longint'(dual_power_cmd[s][i] & 48'hFFFF_FFFF_FFFF);
  return -1;
endfunction

// ---------------------------------------------------------------------------
// Common steps
// ---------------------------------------------------------------------------

// The two-channel tests need the four subchannels
function automatic bit dual_guard();
  check(NumSc == DualSc, $sformatf("two-channel test on a build with %0d subchannels", NumSc));
  return NumSc == DualSc;
endfunction

// Program the block with the configured map, run the four-subchannel power-up list, then refresh
task automatic dual_bring_up();
  dual_entry_t list[$];
  apb.program_timing();
  dual_program_map();
  dual_init_list(list);
  dual_run_list(list, 1'b1);
  enable_refresh();
endtask

task automatic dual_recover();
  dual_entry_t list[$];
  apb.program_timing();
  dual_program_map();
  dual_recovery_list(list);
  dual_run_list(list, 1'b1);
  enable_refresh();
endtask

// Full-line write of given data
function automatic cmb_axi_burst dual_write_data(int p, longint unsigned line, bit [511:0] data,
                                                 bit [7:0] id = 0);
  cmb_axi_burst b;
  b = line_write(p, line, id);
  b.wdata[0] = data[255:0];
  b.wdata[1] = data[511:256];
  b.fill_write_lines();
  return b;
endfunction

function automatic bit [511:0] dual_random_line();
  bit [511:0] d;
  for (int k = 0; k < 16; k++) d[32*k+:32] = test_rng.next();
  return d;
endfunction

// Writes have left the queues and their words have reached the DIMM models
task automatic dual_settle();
  apb.wait_idle();
  wait_cycles(2 * ((cfg.wr_dly > cfg.wr_dly1) ? cfg.wr_dly : cfg.wr_dly1) + 8);
endtask

// Error registers by the register reference
task automatic dual_clear_errors();
  apb.write(RegErrStatus, 32'hF);
  for (int i = 0; i < 4; i++) apb.write(RegErrCountCorr + 4 * i, 0);
  apb.write(RegErrLog0, 0);
endtask

// ERR_LOG0 of one event: VALID, KIND, CH (bit 25), SC within the channel (bit 24), DEVICE, BG,
// BA, COL
function automatic int unsigned dual_err_log0(int unsigned kind, int unsigned s,
                                              int unsigned device, int unsigned bg,
                                              int unsigned ba, int unsigned col);
  return 32'h8000_0000 | (kind << 28) | ((s % 2) << 24) | ((s / 2) << 25) | (device << 16)
      | (bg << 10) | (ba << 8) | col;
endfunction

// ---------------------------------------------------------------------------
// Channel map at full capacity
// ---------------------------------------------------------------------------

// The worked example of the specification's two-channel map, on the test's own map function
function automatic void dual_map_example();
  dual_loc_t a;
  dual_reset_map();
  a = dual_loc(64'h19_8765_4340 >> 6);
  check(a.s == 1 && a.bg == 2 && a.ba == 1 && a.row == 17'h19876 && a.col == 7'h43, $sformatf(
        "map example: s%0d bg%0d ba%0d row 0x%0h col 0x%0h", a.s, a.bg, a.ba, a.row, a.col));
  a = dual_loc(64'h10_0000_0080 >> 6);
  check(a.s == 2 && a.bg == 0 && a.ba == 0 && a.row == 17'h10000 && a.col == 0,
        "map example: top address bit not on row bit 16 of subchannel 2");
  cfg.ch_xor = 17'h0_0002;
  check(dual_loc(64'h661D_950D).s == 3 && dual_loc(64'h661D_950F).s == 1,
        "map example with XOR_CH 0x00002");
  dual_reset_map();
endfunction

// One pass of the map check: every line written once with its own data, the DRAM contents
// compared at the location the map gives, then every line read back once
task automatic dual_map_pass(longint unsigned lines[$]);
  bit [511:0] data[longint unsigned];
  longint unsigned owner[longint unsigned];
  int unsigned per_sc[DualSc];
  longint rd_before;
  longint wr_before;
  dual_check_maps(lines);
  foreach (per_sc[s]) per_sc[s] = 0;
  foreach (lines[i]) begin
    longint unsigned key;
    key = dual_key(lines[i]);
    check(!owner.exists(key), $sformatf("lines 0x%0h and 0x%0h map to one DRAM location",
                                        owner.exists(key) ? owner[key] : 0, lines[i]));
    owner[key] = lines[i];
    per_sc[dual_loc(lines[i]).s]++;
  end
  foreach (per_sc[s]) check(per_sc[s] > 0, $sformatf("no test line maps to subchannel %0d", s));

  dual_watch_clear();
  foreach (lines[i]) begin
    data[lines[i]] = dual_random_line();
    send(i % NumPorts, dual_write_data(i % NumPorts, lines[i], data[lines[i]], 8'(i)));
  end
  drain();
  dual_settle();
  check(dual_wr_total == lines.size(), $sformatf("%0d WR commands for %0d written lines",
                                                 dual_wr_total, lines.size()));
  foreach (lines[i]) begin
    longint unsigned key;
    logic [639:0] word;
    dual_loc_t a;
    key = dual_key(lines[i]);
    a = dual_loc(lines[i]);
    check(dual_wr_count.exists(key) && dual_wr_count[key] == 1, $sformatf(
          "line 0x%0h: %0d WR at s%0d bg%0d ba%0d row 0x%0h col %0d", lines[i],
          dual_wr_count.exists(key) ? dual_wr_count[key] : 0, a.s, a.bg, a.ba, a.row, a.col));
    word = dual_peek(lines[i]);
    check(cmb_tb_ecc::line_data(word) == data[lines[i]], $sformatf(
          "line 0x%0h: s%0d bg%0d ba%0d row 0x%0h col %0d does not hold its data", lines[i], a.s,
          a.bg, a.ba, a.row, a.col));
    check(count_class(word, CW_CLEAN) == 8, $sformatf("line 0x%0h not stored as clean codewords",
                                                      lines[i]));
  end

  // Read back, each from another port
  rd_before = dual_rd_total;
  wr_before = dual_wr_total;
  foreach (lines[i]) send((i + 3) % NumPorts, line_read((i + 3) % NumPorts, lines[i], 8'(i)));
  drain();
  check(dual_rd_total - rd_before == lines.size() && dual_wr_total == wr_before, $sformatf(
        "%0d RD and %0d WR commands for %0d read lines", dual_rd_total - rd_before,
        dual_wr_total - wr_before, lines.size()));
  foreach (lines[i]) begin
    longint unsigned key;
    key = dual_key(lines[i]);
    check(dual_rd_count.exists(key) && dual_rd_count[key] == 1, $sformatf(
          "line 0x%0h: %0d RD at its location", lines[i],
          dual_rd_count.exists(key) ? dual_rd_count[key] : 0));
  end
  $display("dual_map_full: %0d lines, per subchannel %0d %0d %0d %0d, CH %0d XOR_CH 0x%0h SC %0d XOR_SC 0x%0h",
           lines.size(), per_sc[0], per_sc[1], per_sc[2], per_sc[3], cfg.ch_sel, cfg.ch_xor,
           cfg.sc_sel, cfg.sc_xor);
endtask

// Lines over the whole 2^31-line range, the bottom and top ones and every line bit toggled,
// first through the reset map with the channel and subchannel bits hashed, then through a
// random permutation of all 31 bits with every field hashed
task automatic test_dual_map_full();
  longint unsigned lines[$];
  longint unsigned top;
  bit seen[longint unsigned];
  if (!dual_guard()) return;
  dual_map_example();
  top = DualLines - 1;
  lines.push_back(0);
  lines.push_back(top);
  lines.push_back(64'h661D_950D);
  lines.push_back(64'h661D_950F);
  lines.push_back(64'h4000_0002);
  for (int i = 0; i < 31; i++) begin
    lines.push_back(64'd1 << i);
    lines.push_back(top ^ (64'd1 << i));
  end
  for (int i = 0; i < 32; i++) lines.push_back({test_rng.next(), test_rng.next()} % DualLines);
  for (int i = 0; i < lines.size(); i++)
    if (seen.exists(lines[i])) begin
      lines.delete(i);
      i--;
    end else seen[lines[i]] = 1'b1;

  dual_reset_map();
  cfg.ch_xor = 17'h0_0002;
  cfg.sc_xor = 17'h1_8001;
  cfg.set_reference_refresh();
  dual_bring_up();
  apb.read_expect(RegCapacity, 32'h8000_0000, '1);
  apb.read_expect(RegMapCh, cfg.ch_sel, 32'h1F);
  apb.read_expect(RegXorCh, cfg.ch_xor, 32'h1FFFF);
  apb.read_expect(RegXorSc, cfg.sc_xor, 32'h1FFFF);
  dual_map_pass(lines);

  // The permuted map, programmed with traffic off and the block idle
  apb.write(RegCtrl, 0);
  apb.wait_idle();
  dual_hashed_map();
  dual_program_map();
  apb.read_expect(RegMapCh, cfg.ch_sel, 32'h1F);
  apb.read_expect(RegXorCh, cfg.ch_xor, 32'h1FFFF);
  apb.write(RegCtrl, 1);
  dual_map_pass(lines);
endtask

// ---------------------------------------------------------------------------
// Same-ID reads over both channels, returned in reverse order
// ---------------------------------------------------------------------------

// The port 0 lines of one ID go to bank (bg, ba), row 0x300, on all four subchannels. Row 0x300
// is open on subchannel 3, and another row of the bank is open on the others. While a hold list
// keeps the schedulers still, port 1 queues hits to that other row: 12 on subchannel 0, 8 on 1
// and 4 on 2, and then port 0 sends its reads. Hits queued before a miss are served first, so
// the port 0 lines reach the DRAM from subchannel 3 down to subchannel 0, and R must still
// follow AR order.
task automatic dual_split_round(int unsigned round, bit one_burst);
  dual_entry_t hold[$];
  longint unsigned line[DualSc];
  longint unsigned key[DualSc];
  int unsigned bg;
  int unsigned ba;
  int unsigned col;
  bit [7:0] id;
  bg = round % 8;
  ba = (round / 8) % 4;
  col = 3 + round;
  id = 8'(16 * (round % 4) + 5);
  for (int s = 0; s < DualSc; s++) begin
    line[s] = dual_line_of(s, bg, ba, 17'h300, col);
    key[s] = dual_key(line[s]);
  end

  // Open rows
  send(1, line_read(1, line[3], 8'h30));
  for (int s = 0; s < 3; s++) send(1, line_read(1, dual_line_of(s, bg, ba, 17'h3FF, 0), 8'h31));
  drain();

  // Hits queued first, then the reads of one ID, all behind the hold
  dual_hold_list(hold, 120);
  dual_load_list(hold);
  apb.start_list(1'b0);
  for (int n = 0; n < 12; n++)
    for (int s = 0; s < 3; s++)
      if (n < 12 - 4 * s)
        send(1, line_read(1, dual_line_of(s, bg, ba, 17'h3FF, 1 + n), 8'(n % 4)));
  while (master[1].ar_q.size() > 0 || master[1].ar_cur != null) @(posedge clk);
  wait_cycles(16);
  if (one_burst) send(0, line_read(0, line[0], id, 4));
  else for (int s = 0; s < DualSc; s++) send(0, line_read(0, line[s], id));
  apb.wait_list_done();
  drain();

  for (int s = 0; s < DualSc; s++)
    check(dual_rd_last.exists(key[s]), $sformatf("round %0d: the s%0d line was never read",
                                                  round, s));
  if (dual_rd_last.exists(key[0]) && dual_rd_last.exists(key[1]) && dual_rd_last.exists(key[2])
      && dual_rd_last.exists(key[3])) begin
    $display("dual_same_id_split round %0d (%s): RD cycles s0 %0d s1 %0d s2 %0d s3 %0d", round,
             one_burst ? "one burst" : "four bursts", dual_rd_last[key[0]], dual_rd_last[key[1]],
             dual_rd_last[key[2]], dual_rd_last[key[3]]);
    check(dual_rd_last[key[3]] < dual_rd_last[key[2]] && dual_rd_last[key[2]] < dual_rd_last[key[1]]
          && dual_rd_last[key[1]] < dual_rd_last[key[0]], $sformatf(
          "scenario not reached in round %0d: the lines were not read from s3 down to s0", round));
  end
endtask

task automatic test_dual_same_id_split();
  if (!dual_guard()) return;
  dual_reset_map();
  dual_bring_up();
  program_page(0, 8);

  // Distinct data in every line the rounds read
  for (int round = 0; round < 8; round++)
    for (int s = 0; s < DualSc; s++) begin
      send(2, line_write(2, dual_line_of(s, round % 8, (round / 8) % 4, 17'h300, 3 + round), 8'h1));
      for (int n = 0; n < 13; n++)
        send(3, line_write(3, dual_line_of(s, round % 8, (round / 8) % 4, 17'h3FF, n), 8'h2));
    end
  drain();
  dual_watch_clear();
  for (int round = 0; round < 8; round++) dual_split_round(round, round % 2 == 0);

  // Random same-ID traffic from every port over lines that alternate the four subchannels
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = 64'h7_0000 << 6;
    master[p].addr_hi = 64'h7_0200 << 6;
    master[p].id_count = 2;
    master[p].pct_long = 20;
  end
  backpressure(10, 70);
  random_traffic(600, 25);
  drain();
endtask

// ---------------------------------------------------------------------------
// 32 reads outstanding on one subchannel
// ---------------------------------------------------------------------------

// With RREADY low, 32 single-line reads (or one 32-line burst) to one subchannel must all be
// accepted and all reach the DRAM before the first R beat. Then every line returns correctly.
task automatic dual_outstanding_phase(int unsigned s, bit one_burst);
  longint unsigned lines[$];
  int unsigned ar_before;
  int unsigned beats_before;
  int unsigned waited;
  int unsigned issued;
  for (int i = 0; i < 32; i++) begin
    if (one_burst) lines.push_back(dual_line_of(s, 2, 1, 17'h5A0, 0) + i);
    else lines.push_back(dual_line_of(s, i % 8, (i / 8) % 4, 17'h5B0 + i, (5 * i) % 128));
  end
  foreach (lines[i])
    check(dual_loc(lines[i]).s == s, $sformatf("line 0x%0h is not on subchannel %0d", lines[i], s));
  foreach (lines[i]) send(1, line_write(1, lines[i], 8'(i)));
  drain();

  master[0].rready_pct = 0;
  @(posedge clk);
  ar_before = sb.n_rd_bursts;
  beats_before = sb.n_r_beats;
  dual_watch_clear();
  if (one_burst) send(0, line_read(0, lines[0], 8'h21, 32));
  else foreach (lines[i]) send(0, line_read(0, lines[i], 8'(i % 16)));

  // Every line on the PHY while R is held
  waited = 0;
  issued = 0;
  while (waited < 5000) begin
    issued = 0;
    foreach (lines[i]) if (dual_rd_count.exists(dual_key(lines[i]))) issued++;
    if (issued == 32) break;
    @(posedge clk);
    waited++;
  end
  wait_cycles(50);
  check(sb.n_rd_bursts - ar_before == (one_burst ? 1 : 32), $sformatf(
        "s%0d: %0d of %0d read bursts accepted with RREADY low", s, sb.n_rd_bursts - ar_before,
        one_burst ? 1 : 32));
  check(issued == 32, $sformatf("s%0d: only %0d of 32 outstanding reads reached the DRAM", s,
                                issued));
  check(sb.n_r_beats == beats_before, "R beat taken with RREADY low");
  check(master[0].s_rvalid, "no R beat offered after 32 reads returned");
  $display("dual_outstanding_32 s%0d (%s): %0d RD on the PHY after %0d cycles with R held", s,
           one_burst ? "one burst" : "32 bursts", issued, waited);
  master[0].rready_pct = 100;
  drain();
  check(sb.n_r_beats - beats_before == 64, $sformatf("%0d R beats for 32 lines",
                                                     sb.n_r_beats - beats_before));
endtask

task automatic test_dual_outstanding_32();
  if (!dual_guard()) return;

  // Channel and subchannel on the two top line bits, so that a stream stays on one subchannel
  dual_reset_map();
  cfg.sc_sel = 29;
  cfg.ch_sel = 30;
  for (int i = 0; i < ColLineW; i++) cfg.col_sel[i] = i;
  for (int i = 0; i < BgW; i++) cfg.bg_sel[i] = 7 + i;
  for (int i = 0; i < BaW; i++) cfg.ba_sel[i] = 10 + i;
  for (int i = 0; i < RowW; i++) cfg.row_sel[i] = 12 + i;
  cfg.set_reference_refresh();
  dual_bring_up();
  program_page(0, 8);
  dual_outstanding_phase(2, 1'b0);
  dual_outstanding_phase(1, 1'b1);
  dual_outstanding_phase(3, 1'b0);
  dual_outstanding_phase(0, 1'b1);
endtask

// ---------------------------------------------------------------------------
// Four lines returning to one port in one cycle
// ---------------------------------------------------------------------------

// A list that only waits holds the four schedulers while port 0 sends four single-line reads,
// one per subchannel, with four IDs. The banks are closed and equally timed, so the four RDs
// and their read words fall in one cycle. Every round reads lines of new data through the same
// return entries, so a lost or stale line shows in the data.
task automatic test_dual_return_four();
  dual_entry_t hold[$];
  int unsigned rounds_four;
  if (!dual_guard()) return;
  // Same PHY delays on both channels, close-page mode, and no refresh
  dual_reset_map();
  cfg.rd_lat1 = cfg.rd_lat;
  cfg.wr_dly1 = cfg.wr_dly;
  dimm_phy_delays();
  dual_bring_up();
  apb.read_expect(RegPhyDly1, (cfg.rd_lat & 63) | ((cfg.wr_dly & 63) << 8), 32'h3F3F);
  apb.write(RegPage, 32'h0108_0040);

  for (int round = 0; round < 16; round++)
    for (int s = 0; s < DualSc; s++)
      send(1 + round % 7, line_write(1 + round % 7, dual_line_of(s, round % 8, 1, 17'h600 + round, round),
                                     8'(round)));
  drain();
  dual_hold_list(hold, 40);
  dual_load_list(hold);

  rounds_four = 0;
  for (int round = 0; round < 16; round++) begin
    int unsigned four_before;
    int unsigned beats_before;
    four_before = dual_rdata_four;
    beats_before = sb.n_r_beats;
    // RREADY high, toggling at random, or low until all four lines are back
    master[0].rready_pct = (round % 3 == 0) ? 100 : (round % 3 == 1) ? 50 : 0;
    apb.start_list(1'b0);
    for (int s = 0; s < DualSc; s++)
      send(0, line_read(0, dual_line_of(s, round % 8, 1, 17'h600 + round, round), 8'(4 * round + s)));
    apb.wait_list_done();
    if (round % 3 == 2) begin
      wait_cycles(60);
      master[0].rready_pct = 100;
    end
    drain();
    check(sb.n_r_beats - beats_before == 8, $sformatf("round %0d: %0d R beats for four lines",
                                                      round, sb.n_r_beats - beats_before));
    if (dual_rdata_four > four_before) rounds_four++;
  end
  master[0].rready_pct = 100;
  $display("dual_return_four: %0d of 16 rounds returned four lines in one cycle", rounds_four);
  check(rounds_four >= 8, $sformatf(
        "scenario not reached: only %0d of 16 rounds returned four lines in one cycle",
        rounds_four));
endtask

// ---------------------------------------------------------------------------
// Partial writes of one port to both channels, fetched in one cycle
// ---------------------------------------------------------------------------

// Port 1 holds partial writes to subchannel 0 of channel 0 and of channel 1, to the same bank,
// row and column on each, with different strobes. A hold list lines them up, so the merge
// reads and WRs of the two channels run in the same cycles and fetch the port together. The
// stored lines must be the merges computed here from the old data and each write's strobes.
task automatic test_dual_partial_fetch();
  dual_entry_t hold[$];
  int unsigned together;
  int unsigned checked;
  int unsigned parity[2];
  if (!dual_guard()) return;
  dual_reset_map();
  cfg.rd_lat1 = cfg.rd_lat;
  cfg.wr_dly1 = cfg.wr_dly;
  dimm_phy_delays();
  dual_bring_up();
  apb.write(RegPage, 32'h0108_0040);
  dual_hold_list(hold, 80);

  together = 0;
  checked = 0;
  parity = '{0, 0};
  for (int round = 0; round < 12; round++) begin
    int unsigned count;
    longint unsigned line[2][4];
    bit [511:0] merged[2][4];
    count = 1 + round % 4;

    // Old contents: full lines of known data
    for (int c = 0; c < 2; c++)
      for (int k = 0; k < int'(count); k++) begin
        line[c][k] = dual_line_of(2 * c, (round + k) % 8, k % 4, 17'h700 + round, 10 + k);
        merged[c][k] = dual_random_line();
        send(2, dual_write_data(2, line[c][k], merged[c][k], 8'h7));
      end
    drain();
    dual_settle();
    dual_load_list(hold);

    // Partial writes while the schedulers are held, strobes differing between the channels
    apb.start_list(1'b0);
    for (int k = 0; k < int'(count); k++)
      for (int c = 0; c < 2; c++) begin
        cmb_axi_burst b;
        bit [63:0] bytes;
        bytes = {test_rng.next(), test_rng.next()};
        if (c == 1) bytes = ~bytes ^ 64'h0000_00FF_FF00_0000;
        b = partial_write(1, line[c][k], bytes, 8'(k));
        send(1, b);
        for (int i = 0; i < 64; i++)
          if (bytes[i]) merged[c][k][8*i+:8] = b.wdata[i/32][8*(i%32)+:8];
      end
    apb.wait_list_done();
    drain();
    dual_settle();

    // What the DRAM holds, then the reads through the scoreboard
    for (int c = 0; c < 2; c++)
      for (int k = 0; k < int'(count); k++) begin
        logic [639:0] word;
        word = dual_peek(line[c][k]);
        check(cmb_tb_ecc::line_data(word) == merged[c][k], $sformatf(
              "round %0d: partial write %0d to channel %0d stored the wrong bytes", round, k, c));
        check(count_class(word, CW_CLEAN) == 8, $sformatf(
              "round %0d: partial write %0d to channel %0d not stored clean", round, k, c));
        checked++;
      end
    for (int k = 0; k < int'(count); k++) begin
      longint unsigned key0;
      longint unsigned key1;
      key0 = dual_key(line[0][k]);
      key1 = dual_key(line[1][k]);
      if (dual_wr_last.exists(key0) && dual_wr_last.exists(key1)
          && dual_wr_last[key0] == dual_wr_last[key1])
        together++;
      if (dual_wr_last.exists(key0)) parity[dual_wr_last[key0] % 2]++;
      if (dual_wr_last.exists(key1)) parity[dual_wr_last[key1] % 2]++;
      send(3, line_read(3, line[0][k], 8'h3));
      send(4, line_read(4, line[1][k], 8'h4));
    end
    drain();
  end
  $display("dual_partial_fetch: %0d merged lines checked, %0d pairs written in one cycle, WR cycle parities %0d even %0d odd",
           checked, together, parity[0], parity[1]);
  check(parity[0] == 0 || parity[1] == 0, $sformatf(
        "port 1's WRs on local subchannel 0 fall in %0d even and %0d odd cycles", parity[0],
        parity[1]));
  check(together > 0, "scenario not reached: no two merges of port 1 written in one cycle");
endtask

// ---------------------------------------------------------------------------
// Bandwidth cap over four arbiters
// ---------------------------------------------------------------------------

// Port 0 is capped at 6 lines per window of 65 cycles and keeps lines waiting for all four
// subchannels. Ports 1 to 7 keep the read queue of subchannel 0 full at a higher QoS, so port 0's
// lines there stay held, and the lines left late in each window must still reach the other
// subchannels by the rotation. Each window starts the rotation one subchannel further on than the
// window before, whatever its length, so the windows take four patterns in turn. In three of them
// subchannel 0 is in the allowed set in the second cycle, with three lines left, and in one of
// those the rotation also reaches it with the last line, which must then go to subchannel 1 in the
// next cycle. Port 0 sends its lines for subchannels 1 to 3 in the order of the grants that the
// rotation rule gives, ahead of them, so each of those arbiters grants port 0 in every cycle it
// may, and the rule alone fixes the cycle of every grant. Every line's RD must follow its grant,
// and come within Slack cycles of it unless a REF or RFM on its subchannel ran between. A long
// first window (window 0 of the rotation) takes six lines, two for each of subchannels 1 to 3, so
// the test knows which lines each later window grants.

// Line j of port 0 on subchannel s: one row per subchannel, the banks in turn
function automatic longint unsigned dual_cap_line(int unsigned s, int unsigned j);
  return dual_line_of(s, j % 8, (j / 8) % 4, 17'h2000 + s, (j / 32) % 128);
endfunction

// Ports 1 to 7 read subchannel 0 at the top QoS
function automatic void dual_cap_load();
  for (int p = 1; p < int'(NumPorts); p++)
    if (master[p].ar_q.size() < 2)
      send(p, qos_read(p, dual_line_of(0, test_rng.range(7), test_rng.range(3),
                                       17'h1000 + test_rng.range(255), test_rng.range(127)),
                       4'hF, 8'(test_rng.range(7))));
endfunction

function automatic bit dual_maint_between(int unsigned s, longint from, longint upto);
  foreach (dual_maint_times[s][i]) begin
    longint t;
    t = ctrl_cycle(dual_maint_times[s][i]);
    if (t >= from && t <= upto) return 1'b1;
  end
  return 1'b0;
endfunction

// Grant cycles by the rotation rule for windows from cycle first, the first of them being
// window index of the rotation. With L lines left at the start of cycle j of window k, subchannel s
// may take one when L >= 4 or (s - k - j) mod 4 < L. Aging is off, so no subchannel holds a
// turn. Subchannels 1 to 3 take one whenever they may, subchannel 0 never. The grants also go
// into one list in order, as 4 x cycle + subchannel.
function automatic void dual_cap_rule(longint first, int unsigned index, int unsigned windows,
                                      int unsigned window, int unsigned cap,
                                      ref longint grant_at[DualSc][$], ref longint order[$]);
  foreach (grant_at[s]) grant_at[s].delete();
  order.delete();
  for (int k = 0; k < int'(windows); k++) begin
    int left;
    left = cap;
    for (int j = 0; j < int'(window) && left > 0; j++) begin
      longint c;
      int position;
      int taken;
      c = first + k * window + j;
      position = (int'(index) + k + j) % int'(DualSc);
      taken = 0;
      for (int s = 1; s < DualSc; s++)
        if (left >= int'(DualSc) || (s + int'(DualSc) - position) % int'(DualSc) < left) begin
          grant_at[s].push_back(c);
          order.push_back(DualSc * c + s);
          taken++;
        end
      left -= taken;
    end
  end
endfunction

// Lines of port 0 whose RD came before or in the cycle of their grant by the rule, and lines
// whose RD came more than slack cycles after it with no REF or RFM from busy cycles before it
function automatic void dual_cap_judge(longint unsigned lines[DualSc][$], longint grant_at[DualSc][$],
                                       int unsigned skip, int unsigned slack, int unsigned busy,
                                       bit show,
                                       output int unsigned early, output int unsigned late,
                                       output int unsigned excused, output int unsigned missing,
                                       output longint fewest, output longint most);
  early = 0;
  late = 0;
  excused = 0;
  missing = 0;
  fewest = -1;
  most = 0;
  for (int s = 1; s < DualSc; s++)
    foreach (grant_at[s][j]) begin
      longint unsigned key;
      longint g;
      longint r;
      if (skip + j >= lines[s].size()) break;
      key = dual_key(lines[s][skip+j]);
      g = grant_at[s][j];
      if (!dual_rd_last.exists(key)) begin
        missing++;
        continue;
      end
      r = ctrl_cycle(dual_rd_last[key]);
      if (r <= g) begin
        early++;
        if (show && early <= 5)
          $display("sc%0d line %0d of the windows: RD in cycle %0d, its grant by the rotation in cycle %0d",
                   s, j, r, g);
      end else if (r > g + slack) begin
        if (dual_maint_between(s, g - busy, r)) excused++;
        else begin
          late++;
          if (show && late <= 5)
            $display("sc%0d line %0d of the windows: RD in cycle %0d, %0d cycles after its grant by the rotation in cycle %0d, no REF or RFM from cycle %0d",
                     s, j, r, r - g, g, g - busy);
        end
      end
      if (r > g && (fewest < 0 || r - g < fewest)) fewest = r - g;
      if (r > g && r - g > most) most = r - g;
    end
endfunction

task automatic test_dual_cap_rotate();
  localparam int unsigned Window = 65;
  localparam int unsigned CapLines = 6;
  localparam int unsigned Windows = 200;
  localparam int unsigned FirstWindow = 512;
  localparam int unsigned FirstLines = 2;
  localparam int unsigned Lead = 40;
  localparam int unsigned Slack = 32;
  longint unsigned lines[DualSc][$];
  longint grant_at[DualSc][$];
  longint order[$];
  int unsigned next;
  int unsigned busy;
  int unsigned per_sc[DualSc];
  int unsigned expect_sc[DualSc];
  longint first;
  longint ruled;
  longint lifted;
  longint waited;
  longint fewest;
  longint most;
  int unsigned early;
  int unsigned late;
  int unsigned excused;
  int unsigned missing;
  int unsigned worst_over;
  int unsigned total;
  int unsigned caps[MaxPorts];
  string pattern;
  if (!dual_guard()) return;
  dual_reset_map();
  cfg.set_reference_refresh();
  dual_bring_up();
  dual_watch_clear();

  // Cap port 0 only, aging off. WINDOW is in force from the cycle after the write's access
  // cycle, and the first window starts in the cycle after that.
  apb.write(RegArbAge, 0);
  apb.write(RegCapLines, CapLines);
  apb.write(RegCapLines1, 0);
  apb.write(RegCapWindow, FirstWindow);
  first = ctrl_cycle(apb.access_cycle) + 2;
  ruled = first + FirstWindow;

  // The first window's six lines
  for (int s = 1; s < DualSc; s++)
    for (int j = 0; j < int'(FirstLines); j++) begin
      longint unsigned line;
      line = dual_cap_line(s, j);
      dual_cap_key[dual_key(line)] = 1'b1;
      send(0, qos_read(0, line, 4'h0, 8'(s)));
      lines[s].push_back(line);
    end
  waited = 0;
  for (int s = 1; s < DualSc; s++)
    foreach (lines[s][j])
      while (!dual_rd_count.exists(dual_key(lines[s][j])) && waited < 2000) begin
        dual_cap_load();
        @(posedge clk);
        waited++;
      end
  check(waited < 2000, "the first window's lines did not reach the DRAM in 2000 cycles");

  // From the end of the first window on, windows of Window cycles
  apb.write(RegCapWindow, Window);
  check(ctrl_cycle(apb.access_cycle) + 1 < ruled, $sformatf(
        "WINDOW = %0d written in cycle %0d, not before the first window ends in cycle %0d",
        Window, ctrl_cycle(apb.access_cycle), ruled));

  // Two lines that subchannel 0 holds back, with an ID of their own so that nothing waits
  // behind them in R
  for (int k = 0; k < 2; k++) begin
    longint unsigned line;
    line = dual_line_of(0, k, 0, 17'h3000, k);
    dual_cap_key[dual_key(line)] = 1'b1;
    send(0, qos_read(0, line, 4'h0, 8'h0F));
    lines[0].push_back(line);
  end

  dual_cap_rule(ruled, 1, Windows, Window, CapLines, grant_at, order);
  pattern = "";
  for (int k = 0; k < int'(DualSc); k++) begin
    pattern = {pattern, $sformatf(" window %0d:", k + 1)};
    foreach (order[i]) begin
      longint c;
      c = order[i] / DualSc;
      if (c >= ruled + k * Window && c < ruled + (k + 1) * Window)
        pattern = {pattern, $sformatf(" sc%0d +%0d", order[i] % DualSc, c - ruled - k * Window)};
    end
  end

  // Port 0's lines in grant order, each sent Lead cycles before its grant. A port's small
  // FIFOs fill in AR order, so a line sent out of that order could hold up the lines behind it.
  next = 0;
  while (ctrl_cycle(cycle) < ruled + Windows * Window) begin
    while (next < order.size() && order[next] / DualSc <= ctrl_cycle(cycle) + Lead) begin
      longint unsigned line;
      int unsigned s;
      s = order[next] % DualSc;
      line = dual_cap_line(s, lines[s].size());
      dual_cap_key[dual_key(line)] = 1'b1;
      send(0, qos_read(0, line, 4'h0, 8'(s)));
      lines[s].push_back(line);
      next++;
    end
    dual_cap_load();
    @(posedge clk);
  end
  apb.write(RegCapWindow, 0);
  lifted = ctrl_cycle(apb.access_cycle) + 1;
  drain(400_000);

  // Up to the cycle the cap is lifted, at most CapLines per window begun
  worst_over = 0;
  total = 0;
  foreach (per_sc[s]) per_sc[s] = 0;
  foreach (dual_cap_times[i]) begin
    longint t;
    longint begun;
    t = ctrl_cycle(dual_cap_times[i] & ((64'd1 << 56) - 1));
    if (t >= lifted) continue;
    total++;
    per_sc[dual_cap_times[i] >> 56]++;
    begun = (t < ruled) ? 1 : 2 + (t - ruled) / Window;
    if (longint'(total) > begun * CapLines && total - begun * CapLines > worst_over)
      worst_over = total - begun * CapLines;
  end

  // Every line granted by the rule: its RD after the grant, and within Slack cycles of it
  foreach (expect_sc[s]) expect_sc[s] = 0;
  for (int s = 1; s < DualSc; s++) begin
    expect_sc[s] = FirstLines + grant_at[s].size();
    check(lines[s].size() >= expect_sc[s], $sformatf(
          "port 0 sent %0d lines to subchannel %0d, fewer than the %0d the rule grants",
          lines[s].size(), s, expect_sc[s]));
  end
  // A REF or RFM closes its banks for up to tRFC_AB
  busy = (cfg.tim[13] + 7) / 8 + 8;
  dual_cap_judge(lines, grant_at, FirstLines, Slack, busy, 1'b1, early, late, excused, missing,
                 fewest, most);

  // The same judgement with the windows one or two cycles away, and with the rotation of window
  // 1 starting at another subchannel, to show how far a mismatch is
  if (early + late > 0) begin
    for (int shift = -2; shift <= 2; shift++) begin
      longint other_at[DualSc][$];
      longint other_order[$];
      int unsigned other_early;
      int unsigned other_late;
      int unsigned other_excused;
      int unsigned other_missing;
      longint other_fewest;
      longint other_most;
      if (shift == 0) continue;
      dual_cap_rule(ruled + shift, 1, Windows, Window, CapLines, other_at, other_order);
      dual_cap_judge(lines, other_at, FirstLines, Slack, busy, 1'b0, other_early, other_late,
                     other_excused, other_missing, other_fewest, other_most);
      $display("dual_cap_rotate: with the windows %0d cycles later, %0d lines early and %0d late",
               shift, other_early, other_late);
    end
    for (int index = 0; index < int'(DualSc); index++) begin
      longint other_at[DualSc][$];
      longint other_order[$];
      int unsigned other_early;
      int unsigned other_late;
      int unsigned other_excused;
      int unsigned other_missing;
      longint other_fewest;
      longint other_most;
      if (index == 1) continue;
      dual_cap_rule(ruled, index, Windows, Window, CapLines, other_at, other_order);
      dual_cap_judge(lines, other_at, FirstLines, Slack, busy, 1'b0, other_early, other_late,
                     other_excused, other_missing, other_fewest, other_most);
      $display("dual_cap_rotate: with the rotation of the window from cycle %0d starting at subchannel %0d, %0d lines early and %0d late",
               ruled, index, other_early, other_late);
    end
  end

  $display("dual_cap_rotate: windows 1 and up of %0d cycles from cycle %0d (cycle mod 4 = %0d), grants by the rule:%s, and so on",
           Window, ruled, ruled % DualSc, pattern);
  $display("dual_cap_rotate: port 0 got %0d lines before the cap was lifted in cycle %0d, per subchannel %0d %0d %0d %0d, by the rule %0d %0d %0d %0d and more in the window the lift ended, most over the cap %0d",
           total, lifted, per_sc[0], per_sc[1], per_sc[2], per_sc[3], expect_sc[0], expect_sc[1],
           expect_sc[2], expect_sc[3], worst_over);
  $display("dual_cap_rotate: RD %0d to %0d cycles after the grant, %0d before or in it, %0d later than %0d cycles with no REF or RFM near (%0d more with one), %0d never read",
           fewest, most, early, late, Slack, excused, missing);
  check(worst_over == 0, $sformatf("port 0 passed its cap by %0d lines", worst_over));
  check(total * 10 >= (Windows + 1) * CapLines * 7, $sformatf(
        "port 0 got %0d lines in %0d windows, far below its cap of %0d each", total, Windows + 1,
        CapLines));
  check(early == 0, $sformatf("%0d lines of port 0 reached the DRAM before the rotation granted them",
                              early));
  check(late == 0, $sformatf("%0d lines of port 0 reached the DRAM more than %0d cycles after the rotation granted them",
                             late, Slack));
  check(missing == 0, $sformatf("%0d lines of port 0 never reached the DRAM", missing));
  check(per_sc[0] == 0, $sformatf(
        "subchannel 0 granted %0d of port 0's lines under the cap, against higher-QoS heads",
        per_sc[0]));
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(0, 0, caps);
endtask

// ---------------------------------------------------------------------------
// Writes from all eight ports to both channels
// ---------------------------------------------------------------------------

task automatic test_dual_all_ports_write();
  longint unsigned base;
  if (!dual_guard()) return;
  dual_reset_map();
  cfg.ch_xor = 17'h0_0003;
  cfg.sc_xor = 17'h1_0001;
  cfg.bg_xor[1] = 17'h0_0421;
  cfg.set_reference_refresh();
  dual_bring_up();
  base = 64'h12_0000;
  dual_watch_clear();

  // Every port writes its own lines of all four subchannels and shared lines, all at once
  for (int p = 0; p < int'(NumPorts); p++)
    for (int i = 0; i < 24; i++) send(p, line_write(p, base + 24 * p + i, 8'(i % 4)));
  for (int p = 0; p < int'(NumPorts); p++)
    for (int i = 0; i < 6; i++) begin
      send(p, partial_write(p, base + 200 + i, {test_rng.next(), test_rng.next()}, 8'h9));
      send(p, master[p].make(1'b1, (base + 208 + 2 * p) << 6, 4 + 2 * i, 5, BURST_INCR, 8'hA));
    end
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = base << 6;
    master[p].addr_hi = (base + 256) << 6;
    master[p].pct_long = 5;
  end
  backpressure(5, 90);
  random_traffic(800, 100);
  drain();
  for (int s = 0; s < DualSc; s++)
    check(dual_sc_wr[s] > 0, $sformatf("no WR on subchannel %0d", s));
  $display("dual_all_ports_write: WR per subchannel %0d %0d %0d %0d, %0d write bursts",
           dual_sc_wr[0], dual_sc_wr[1], dual_sc_wr[2], dual_sc_wr[3], sb.n_wr_bursts);
  read_block(base, 256);
endtask

// ---------------------------------------------------------------------------
// Command list, power-down and self-refresh on both channels
// ---------------------------------------------------------------------------

// MRW and MPC with every kind of mask go to exactly the subchannels the mask names, and each
// DRAM reset pin follows the entries that name its channel (or every pin for an empty mask)
task automatic dual_list_masks();
  dual_entry_t list[$];
  longint expect_cmds[DualSc][$];
  int unsigned masks[$];
  logic [1:0] pins_expected[$];
  int unsigned addr;
  dual_watch_clear();
  dual_pins_seen.delete();
  dual_pins_on = 1'b1;

  // Pins: channel 0 up, channel 1 up, channel 1 down, both down (empty mask), both up
  list.push_back(dual_op(ListOpDramResetHigh, 4'b0001, 30));
  list.push_back(dual_op(ListOpDramResetHigh, 4'b1000, 30));
  list.push_back(dual_op(ListOpDramResetLow, 4'b0100, 30));
  list.push_back(dual_op(ListOpDramResetLow, 4'b0000, 30));
  list.push_back(dual_op(ListOpDramResetHigh, 4'b1111, 60));
  pins_expected.push_back(2'b01);
  pins_expected.push_back(2'b11);
  pins_expected.push_back(2'b01);
  pins_expected.push_back(2'b00);
  pins_expected.push_back(2'b11);
  list.push_back(dual_op(CMD_PREA, 15, (cfg.tim[1] + 7) / 8 + 1));

  // Mode register writes, one mask per entry, each with its own address and operand
  for (int i = 0; i < 4; i++) masks.push_back(1 << i);
  masks.push_back(4'b0101);
  masks.push_back(4'b0110);
  masks.push_back(4'b1111);
  masks.push_back(4'b1100);
  masks.push_back(4'b0011);
  foreach (masks[i]) begin
    addr = 16'h0100 * (i + 1) | (8'h11 * i);
    list.push_back(dual_op(CMD_MRW, masks[i], 4, addr));
    for (int s = 0; s < DualSc; s++)
      if (masks[i][s]) expect_cmds[s].push_back((longint'(CMD_MRW) << 32) | addr);
  end
  list.push_back(dual_op(CMD_MPC, 4'b1010, 60, 8'h05));
  list.push_back(dual_op(CMD_MPC, 4'b0101, 60, 8'h05));
  list.push_back(dual_op(CMD_MPC, 4'b1111, 8, 8'h04));
  for (int s = 0; s < DualSc; s++) begin
    expect_cmds[s].push_back((longint'(CMD_MPC) << 32) | 8'h05);
    expect_cmds[s].push_back((longint'(CMD_MPC) << 32) | 8'h04);
  end
  list.push_back(dual_op(ListOpTrafficOn, 0, 0));
  list.push_back(dual_op(ListOpEnd, 0, 0));
  dual_run_list(list, 1'b1);
  dual_pins_on = 1'b0;

  check(dual_pins_seen.size() == pins_expected.size(), $sformatf(
        "dram_reset_n took %0d levels during the list, expected %0d", dual_pins_seen.size(),
        pins_expected.size()));
  foreach (pins_expected[i])
    if (i < dual_pins_seen.size())
      check(dual_pins_seen[i] === pins_expected[i], $sformatf(
            "dram_reset_n level %0d is %b, expected %b", i, dual_pins_seen[i], pins_expected[i]));
  for (int s = 0; s < DualSc; s++) begin
    check(dual_list_cmds[s].size() == expect_cmds[s].size(), $sformatf(
          "s%0d got %0d MRW and MPC commands, expected %0d", s, dual_list_cmds[s].size(),
          expect_cmds[s].size()));
    for (int i = 0; i < expect_cmds[s].size(); i++)
      if (i < dual_list_cmds[s].size())
        check(dual_list_cmds[s][i] == expect_cmds[s][i], $sformatf(
              "s%0d command %0d is 0x%0h, expected 0x%0h", s, i, dual_list_cmds[s][i],
              expect_cmds[s][i]));
  end
endtask

// All four DIMMs asleep at once after an entry that began at cycle from, each having had the
// same number of entry commands since
task automatic dual_wait_asleep(int unsigned code, longint from);
  int unsigned waited;
  bit all;
  longint first;
  longint last;
  waited = 0;
  all = 1'b0;
  while (!all && waited < 4000) begin
    all = 1'b1;
    for (int s = 0; s < DualSc; s++) if (!dimm_asleep(s)) all = 1'b0;
    if (!all) begin
      @(posedge clk);
      waited++;
    end
  end
  check(all, $sformatf("the four subchannels were never asleep together after command %0d", code));
  first = -1;
  last = -1;
  for (int s = 0; s < DualSc; s++) begin
    longint t;
    t = dual_power_first(s, code, from);
    check(t >= 0, $sformatf("s%0d did not get command %0d", s, code));
    check(dual_power_count(s, code, from) == dual_power_count(0, code, from), $sformatf(
          "s%0d got command %0d %0d times, s0 %0d times", s, code, dual_power_count(s, code, from),
          dual_power_count(0, code, from)));
    if (t >= 0 && (first < 0 || t < first)) first = t;
    if (t > last) last = t;
  end
  $display("dual_list_power: command %0d on the four subchannels from cycle %0d to %0d", code,
           first, last);
endtask

// Work to one subchannel wakes all four, each exit within 8 cycles of the handshake
task automatic dual_wake(int unsigned s_work, bit write, longint unsigned line, int unsigned code);
  cmb_axi_burst b;
  longint from;
  check(dual_loc(line).s == s_work, "wake-up line on the wrong subchannel");
  dual_wait_asleep(code == CMD_PDX ? CMD_PDE : CMD_SRE, 0);
  from = dual_now;
  if (write) b = line_write(5, line, 8'h31);
  else b = line_read(5, line, 8'h32);
  send(5, b);
  drain();
  for (int s = 0; s < DualSc; s++) begin
    longint t;
    t = dual_power_first(s, code, from);
    check(t >= 0 && t - b.addr_time <= 8, $sformatf(
          "s%0d exit %0d at cycle %0d for the handshake of cycle %0d on s%0d", s, code, t,
          b.addr_time, s_work));
    check(!dimm_asleep(s), $sformatf("s%0d DIMM still asleep after the wake-up", s));
  end
endtask

task automatic test_dual_list_power();
  longint unsigned base;
  longint from;
  int unsigned st;
  if (!dual_guard()) return;
  dual_reset_map();
  apb.program_timing();
  dual_program_map();
  dual_list_masks();
  check(dram_reset_n === '1, "a DRAM reset pin low after the list");
  apb.read(RegStatus, st);
  check(st[2] && st[5] && st[3], $sformatf(
        "STATUS 0x%08h after the list: DRAM_RESET_N, DRAM_RESET_N1 and TRAFFIC_EN not all set", st));

  // Data over all four subchannels, with refresh on
  cfg.set_reference_refresh();
  enable_refresh();
  base = 64'h3_0000;
  durable_block(base, 64);

  // Power-down: both channels enter together, and a read of one subchannel wakes all
  from = dual_now;
  power_timers(64, 0);
  wait_power(PowerDown);
  dual_wait_asleep(CMD_PDE, from);
  dual_wake(3, 1'b0, base + 3, CMD_PDX);
  wait_power(PowerActive);
  from = dual_now;
  wait_power(PowerDown);
  dual_wait_asleep(CMD_PDE, from);
  dual_wake(0, 1'b1, base + 4, CMD_PDX);
  power_timers(0, 0);
  wait_power(PowerActive);

  // Self-refresh by command, held over two intervals, left by a write to channel 0
  from = dual_now;
  apb.write(RegPowerCmd, SrEnter);
  wait_power(PowerSelfRefresh);
  dual_wait_asleep(CMD_SRE, from);
  wait_cycles(2 * cfg.ref_interval);
  dual_wake(1, 1'b1, base + 9, CMD_SRX);
  wait_power(PowerActive);

  // Self-refresh by the idle timer, left by a read of channel 1
  from = dual_now;
  power_timers(0, 400);
  wait_power(PowerSelfRefresh, 6000);
  dual_wait_asleep(CMD_SRE, from);
  wait_cycles(cfg.ref_interval);
  dual_wake(2, 1'b0, base + 6, CMD_SRX);
  power_timers(0, 0);
  wait_power(PowerActive);
  read_block(base, 64);
  for (int s = 0; s < DualSc; s++)
    check(dimm_max_debt_seen(s) <= cfg.ref_postpone, $sformatf(
          "s%0d owed %0d refreshes, limit %0d", s, dimm_max_debt_seen(s), cfg.ref_postpone));
endtask

// ---------------------------------------------------------------------------
// Reset in mid-burst on both channels, then self-refresh
// ---------------------------------------------------------------------------

task automatic test_dual_reset_midburst_sr();
  longint unsigned base;
  cmb_axi_burst wb;
  cmb_axi_burst wb2;
  int unsigned waited;
  longint from;
  if (!dual_guard()) return;
  dual_reset_map();
  cfg.set_reference_refresh();
  dual_bring_up();
  base = 64'h9000;
  durable_block(base, 256);
  dual_watch_clear();

  // Long writes over all four subchannels and long reads, cut by rst_n alone
  wb = master[0].make(1'b1, base << 6, 256, 5, BURST_INCR, 8'h5);
  wb2 = master[6].make(1'b1, (base + 192) << 6, 128, 5, BURST_INCR, 8'h6);
  master[0].w_gap_pct = 30;
  master[6].w_gap_pct = 20;
  send(0, wb);
  send(6, wb2);
  send(NumPorts - 1, master[NumPorts-1].make(1'b0, (base + 128) << 6, 256, 5, BURST_INCR, 8'h7));
  send(3, master[3].make(1'b0, (base + 8) << 6, 64, 5, BURST_INCR, 8'h8));
  waited = 0;
  while (wb.w_sent < 90 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(wb.w_sent >= 90 && wb.w_sent < 256, $sformatf("reset not mid-burst (%0d W beats)",
                                                      wb.w_sent));
  check(dual_sc_wr[0] + dual_sc_wr[1] > 0 && dual_sc_wr[2] + dual_sc_wr[3] > 0,
        "scenario not reached: no WR on one of the channels before the reset");
  for (int s = 0; s < DualSc; s++) dimm_param_sc(s, "POSTPONE", 4);
  controller_reset(3);
  check(dram_reset_n === '1, "a DRAM reset pin changed with rst_n alone");
  dual_recover();
  master[0].w_gap_pct = 0;
  master[6].w_gap_pct = 0;

  // Self-refresh by command on both channels, held over two intervals, left by work
  from = dual_now;
  apb.write(RegPowerCmd, SrEnter);
  wait_power(PowerSelfRefresh);
  dual_wait_asleep(CMD_SRE, from);
  wait_cycles(2 * cfg.ref_interval + test_rng.range(300));
  dual_wake(2, 1'b0, base + 10, CMD_SRX);
  wait_power(PowerActive);

  // Durable lines keep their values, cut lines are undefined until written again
  read_block(base, 256);
  for (int i = 0; i < 256; i += 2) send(i % NumPorts, line_write(i % NumPorts, base + i, 8'(i)));
  drain();
  read_block(base, 256);
  for (int s = 0; s < DualSc; s++) begin
    check(dimm_max_debt_seen(s) <= 4, $sformatf("s%0d DRAM owed %0d refreshes across the reset",
                                                 s, dimm_max_debt_seen(s)));
    check(dual_power_count(s, CMD_SRE, from) == 1 && dual_power_count(s, CMD_SRX, from) >= 1,
          $sformatf("s%0d saw %0d SRE and %0d SRX after the recovery", s,
                    dual_power_count(s, CMD_SRE, from), dual_power_count(s, CMD_SRX, from)));
  end
endtask

// ---------------------------------------------------------------------------
// Each reset alone in mid-traffic
// ---------------------------------------------------------------------------

// Random traffic on every port over a durable block, stopped by the reset
task automatic dual_traffic_then(longint unsigned base);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = base << 6;
    master[p].addr_hi = (base + 64) << 6;
  end
  backpressure(10, 80);
  fork
    random_traffic(100000, 50);
  join_none
  wait_cycles(800 + test_rng.range(300));
  traffic_stop = 1'b1;
  wait_cycles(2);
  traffic_stop = 1'b0;
  check(sb.open_reads() + sb.open_writes() > 0, "reset did not land in mid-traffic");
endtask

// APB in the first cycle after the release, and a register write that sticks
task automatic dual_first_apb();
  int unsigned rdata;
  bit slverr;
  apb.access(1'b0, RegTimBase, 0, 4'h0, rdata, slverr);
  check(!slverr && rdata[10:0] == 43, $sformatf(
        "APB read in the first cycle after reset: 0x%08h slverr %0d", rdata, slverr));
  apb.access(1'b1, RegTimBase + 4 * 18, 21, 4'hF, rdata, slverr);
  check(!slverr, "APB write in the second access after reset refused");
  apb.read_expect(RegTimBase + 4 * 18, 21, 32'h7FF);
  apb.read_expect(RegCtrl, 0, '1);
endtask

// Held AR and AW on every port while the list runs; both go through in the first ready cycle
task automatic dual_held_access(longint unsigned base, bit power_up);
  dual_entry_t list[$];
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].first_ar = -1;
    master[p].first_aw = -1;
    send(p, line_read(p, base + p, 8'h1));
    send(p, line_write(p, base + 16 + p, 8'h2));
    pwr_first_arready[p] = -1;
    pwr_first_awready[p] = -1;
  end
  pwr_watch_ready = 1'b1;
  wait_cycles(10);
  for (int p = 0; p < int'(NumPorts); p++)
    check(master[p].first_ar < 0 && master[p].first_aw < 0 && !master[p].s_arready
          && !master[p].s_awready && !master[p].s_wready, $sformatf(
          "p%0d ready before traffic was enabled", p));
  apb.program_timing();
  dual_program_map();
  if (power_up) dual_init_list(list);
  else dual_recovery_list(list);
  dual_run_list(list, 1'b1);
  enable_refresh();
  drain();
  pwr_watch_ready = 1'b0;
  for (int p = 0; p < int'(NumPorts); p++)
    check(master[p].first_ar >= 0 && master[p].first_ar == pwr_first_arready[p]
          && master[p].first_aw == pwr_first_awready[p], $sformatf(
          "p%0d held AR accepted at %0d (ready from %0d), AW at %0d (ready from %0d)", p,
          master[p].first_ar, pwr_first_arready[p], master[p].first_aw, pwr_first_awready[p]));
endtask

task automatic test_dual_reset_alone();
  longint unsigned base;
  int unsigned st;
  if (!dual_guard()) return;
  dual_reset_map();
  cfg.set_reference_refresh();
  dual_bring_up();
  base = 64'h2800;
  durable_block(base, 64);

  // rst_n alone: the DRAM keeps running, so both pins stay high and the recovery list follows
  dual_traffic_then(base);
  for (int s = 0; s < DualSc; s++) dimm_param_sc(s, "POSTPONE", 4);
  controller_reset(8);
  dual_first_apb();
  check(dram_reset_n === '1, "a DRAM reset pin changed with rst_n alone");
  apb.read(RegStatus, st);
  check(st[2] && st[5] && !st[3] && st[17:16] == 0, $sformatf("STATUS 0x%08h after rst_n alone",
                                                               st));
  backpressure(0, 100);
  dual_held_access(base + 32, 1'b0);
  random_traffic(300, 50);
  drain();
  read_block(base, 64);
  for (int s = 0; s < DualSc; s++)
    check(dimm_max_debt_seen(s) <= 4, $sformatf("s%0d DRAM owed %0d refreshes across the reset",
                                                 s, dimm_max_debt_seen(s)));

  // por_n with rst_n, released in the other order: both pins low, then the power-up list.
  // The DRAM is reset, so its refresh count starts again, and its contents count as lost:
  // every line read afterwards is written again first.
  durable_block(base, 64);
  dual_traffic_then(base);
  // por_n resets the controller too, but the masters see only rst_n, so they are flushed and
  // sampled again with it, just after they sampled the ports, as the scoreboard is
  @(negedge clk);
  #0.2;
  por_n = 1'b0;
  #0.05;
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].flush();
    master[p].in_reset = 1'b1;
    master[p].sample();
  end
  sb.controller_reset(-1, cycle);
  apb.traffic_may_start = 1'b0;
  apb.list_running = 1'b0;
  @(posedge clk);
  #0.3;
  rst_n = 1'b0;
  wait_cycles(2);
  check(dram_reset_n === '0, "a DRAM reset pin high during por_n");
  for (int s = 0; s < DualSc; s++) dimm_param_sc(s, "REF_CHECK", 0);
  wait_cycles(4);
  #0.7;
  por_n = 1'b1;
  wait_cycles(3);
  #0.7;
  rst_n = 1'b1;
  dual_first_apb();
  check(dram_reset_n === '0, "a DRAM reset pin high after por_n");
  apb.read(RegStatus, st);
  check(!st[2] && !st[5] && !st[3] && st[17:16] == 0, $sformatf("STATUS 0x%08h after por_n",
                                                                 st));
  backpressure(0, 100);
  dual_held_access(base + 32, 1'b1);
  check(dram_reset_n === '1, "a DRAM reset pin low after the power-up list");
  for (int i = 0; i < 64; i++) send(i % NumPorts, line_write(i % NumPorts, base + i, 8'(i)));
  drain();
  random_traffic(300, 50);
  drain();
  read_block(base, 64);
endtask

// ---------------------------------------------------------------------------
// A failed device on each subchannel of both channels
// ---------------------------------------------------------------------------

// Whether a read of the stored word is corrected with device d stuck at value: some codeword
// must hold a symbol other than the stuck one at the device's position
function automatic bit dual_device_hits(logic [639:0] word, int unsigned device, byte unsigned value);
  int unsigned position;
  position = (device < 8) ? device + 2 : device - 8;
  for (int k = 0; k < 8; k++)
    if (cmb_tb_ecc::symbol(1'b0, word, k, position) != {value[3:0], value[3:0]}) return 1'b1;
  return 1'b0;
endfunction

task automatic test_dual_device_fault();
  longint unsigned lines[DualSc][$];
  int unsigned status;
  int unsigned counts[4];
  int unsigned log0;
  int unsigned log1;
  int unsigned slverr_before;
  if (!dual_guard()) return;
  dual_reset_map();
  cfg.set_reference_refresh();
  dual_bring_up();
  for (int s = 0; s < DualSc; s++)
    for (int i = 0; i < 6; i++) begin
      lines[s].push_back(dual_line_of(s, (s + i) % 8, i % 4, 17'h1200 + 3 * s + i, 7 * i + s));
      send(i % NumPorts, line_write(i % NumPorts, lines[s][i], 8'(i)));
    end
  drain();
  dual_settle();
  slverr_before = sb.n_slverr_lines;

  for (int s = 0; s < DualSc; s++) begin
    int unsigned device;
    byte unsigned value;
    int unsigned expected;
    dual_loc_t a;
    device = (s == 3) ? 9 : 1 + 3 * s;
    value = 8'(8'h5A + 8'h11 * s);
    expected = 0;
    for (int i = 0; i < lines[s].size(); i++)
      if (dual_device_hits(dual_peek(lines[s][i]), device, value)) expected++;
    check(dual_device_hits(dual_peek(lines[s][0]), device, value),
          "the first line would read clean under the fault");
    dual_clear_errors();
    dimm_inject_device(s, device, value, 1'b1);

    // The first line alone, so the log holds it, then the rest from several ports, which
    // leave the log as it is and set OVERFLOW
    a = dual_loc(lines[s][0]);
    send(s, line_read(s, lines[s][0], 8'h40));
    drain();
    apb.read(RegErrLog0, log0);
    apb.read(RegErrLog1, log1);
    check(log0 == dual_err_log0(0, s, device, a.bg, a.ba, a.col), $sformatf(
          "ERR_LOG0 0x%08h after device %0d failed on channel %0d subchannel %0d, expected 0x%08h",
          log0, device, s / 2, s % 2, dual_err_log0(0, s, device, a.bg, a.ba, a.col)));
    check(log1 == a.row, $sformatf("ERR_LOG1 0x%08h, expected row 0x%0h", log1, a.row));
    for (int i = 1; i < lines[s].size(); i++)
      send((s + i) % NumPorts, line_read((s + i) % NumPorts, lines[s][i], 8'(i)));
    drain();
    dimm_inject_device(s, device, 8'h00, 1'b0);

    apb.read(RegErrLog0, log0);
    apb.read(RegErrStatus, status);
    for (int i = 0; i < 4; i++) apb.read(RegErrCountCorr + 4 * i, counts[i]);
    check(log0 == (dual_err_log0(0, s, device, a.bg, a.ba, a.col) | (expected > 1 ? 32'h4000_0000 : 0)),
          $sformatf("ERR_LOG0 0x%08h after %0d corrected reads on channel %0d subchannel %0d",
                    log0, expected, s / 2, s % 2));
    check(status == 32'h1, $sformatf("ERR_STATUS 0x%0h after a failed device on s%0d", status, s));
    check(counts[0] == expected && counts[1] == 0 && counts[2] == 0 && counts[3] == 0, $sformatf(
          "s%0d: counters %0d %0d %0d %0d, expected %0d corrected", s, counts[0], counts[1],
          counts[2], counts[3], expected));

    // Clean again without the fault
    for (int i = 0; i < lines[s].size(); i++)
      send(i % NumPorts, line_read(i % NumPorts, lines[s][i], 8'(i)));
    drain();
    apb.read(RegErrCountCorr, counts[0]);
    check(counts[0] == expected, "corrected count moved after the fault was removed");
  end
  check(sb.n_slverr_lines == slverr_before, $sformatf("%0d SLVERR lines under failed x4 devices",
                                                      sb.n_slverr_lines - slverr_before));
endtask

// ---------------------------------------------------------------------------
// Map writes refused under traffic
// ---------------------------------------------------------------------------

// Writes and reads of lines that must land where the map gives them, each once
task automatic dual_map_traffic(longint unsigned base);
  longint unsigned lines[$];
  for (int i = 0; i < 32; i++) lines.push_back(base + 37 * i);
  dual_check_maps(lines);
  dual_settle();
  dual_watch_clear();
  foreach (lines[i]) send(i % NumPorts, line_write(i % NumPorts, lines[i], 8'(i)));
  drain();
  foreach (lines[i]) send((i + 1) % NumPorts, line_read((i + 1) % NumPorts, lines[i], 8'(i)));
  drain();
  foreach (lines[i]) begin
    longint unsigned key;
    key = dual_key(lines[i]);
    check(dual_wr_count.exists(key) && dual_wr_count[key] == 1 && dual_rd_count.exists(key)
          && dual_rd_count[key] == 1, $sformatf("line 0x%0h not written and read once where the map puts it",
                                                lines[i]));
  end
  check(dual_wr_total == lines.size() && dual_rd_total == lines.size(), $sformatf(
        "%0d WR and %0d RD for %0d lines", dual_wr_total, dual_rd_total, lines.size()));
endtask

task automatic test_dual_map_refused();
  int unsigned sel0;
  int unsigned new_sel0;
  int unsigned row0;
  int unsigned new_row0;
  cmb_axi_burst held;
  int unsigned st;
  if (!dual_guard()) return;
  dual_reset_map();
  cfg.set_reference_refresh();
  dual_bring_up();
  sel0 = cfg.sel_word(cfg.sc_sel, cfg.bg_sel[0], cfg.bg_sel[1], cfg.bg_sel[2]);
  row0 = cfg.row_word(0);

  // Traffic enabled, with and without bursts in flight, and in self-refresh
  expect_refused(RegMapCh, 5);
  expect_refused(RegXorCh, 17'h0_0F0F);
  expect_refused(RegMapSel0, sel0 ^ 32'h0000_0001);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = 64'h4000 << 6;
    master[p].addr_hi = 64'h4400 << 6;
  end
  fork
    random_traffic(200, 50);
    begin
      wait_cycles(100);
      expect_refused(RegMapCh, 14);
      expect_refused(RegXorCh, 17'h1_0001);
      expect_refused(RegMapSel0, 32'h0B0A_0901);
    end
  join
  drain();

  // Self-refresh with traffic enabled is no exception
  apb.wait_idle();
  apb.write(RegPowerCmd, SrEnter);
  wait_power(PowerSelfRefresh);
  expect_refused(RegMapCh, 14);
  expect_refused(RegXorCh, 17'h1_0001);
  expect_refused(RegMapSel0, 32'h0B0A_0901);
  apb.write(RegPowerCmd, SrExit);
  wait_power(PowerActive);
  apb.read_expect(RegMapCh, 1, 32'h1F);
  apb.read_expect(RegXorCh, 0, 32'h1FFFF);
  apb.read_expect(RegMapSel0, sel0, 32'h1F1F1F1F);
  dual_map_traffic(64'h8_0000);

  // Traffic off but a read burst still held: the block is busy, so still refused
  master[0].rready_pct = 0;
  held = line_read(0, 64'h5000, 8'h3, 8);
  send(0, held);
  while (held.addr_time < 0) @(posedge clk);
  wait_cycles(40);
  apb.write(RegCtrl, 0);
  apb.read(RegStatus, st);
  check(!st[4], "scenario not reached: block idle with an R burst held");
  expect_refused(RegMapCh, 14);
  expect_refused(RegXorCh, 17'h1_0001);
  expect_refused(RegMapSel0, 32'h0B0A_0901);
  apb.read_expect(RegMapCh, 1, 32'h1F);
  master[0].rready_pct = 100;
  drain();
  apb.wait_idle();

  // Traffic off and idle: accepted. The channel bit moves to line bit 14 (row bit 0 takes bit
  // 1), XOR_CH and XOR_SC hash row bits, and the subchannel bit stays line bit 0.
  cfg.ch_sel = 14;
  cfg.row_sel[0] = 1;
  cfg.ch_xor = 17'h1_0421;
  cfg.sc_xor = 17'h0_8810;
  new_sel0 = cfg.sel_word(cfg.sc_sel, cfg.bg_sel[0], cfg.bg_sel[1], cfg.bg_sel[2]);
  new_row0 = cfg.row_word(0);
  dual_map_write(RegMapCh, cfg.ch_sel);
  dual_map_write(RegXorCh, cfg.ch_xor);
  dual_map_write(RegMapSel0, new_sel0);
  dual_map_write(RegMapRow0, new_row0);
  dual_map_write(RegXorSc, cfg.sc_xor);
  apb.read_expect(RegMapCh, 14, 32'h1F);
  apb.read_expect(RegXorCh, cfg.ch_xor, 32'h1FFFF);
  apb.read_expect(RegMapSel0, new_sel0, 32'h1F1F1F1F);
  apb.read_expect(RegMapRow0, new_row0, 32'h1F1F1F1F);
  apb.write(RegCtrl, 1);
  dual_map_traffic(64'hA_0000);
endtask

// ---------------------------------------------------------------------------
// Same-ID read accepted around the return of an earlier line
// ---------------------------------------------------------------------------

int unsigned dual_race_reads = 0;

// One trial on an idle port: read A, then read B with the same ID sent lead cycles later. The
// cycles returned are those in which the master saw each handshake, A's AR and last R beat, B's
// AR, and the first read word on A's subchannel at the PHY.
task automatic dual_race_trial(int p, longint unsigned line_a, longint unsigned line_b,
                               bit [7:0] id, int unsigned s_a, int lead, output longint a_ar,
                               output longint a_word, output longint a_last, output longint b_ar);
  cmb_axi_burst a;
  cmb_axi_burst b;
  longint start;
  bit b_sent;
  a = line_read(p, line_a, id);
  b = line_read(p, line_b, id);
  send(p, a);
  start = cycle;
  b_sent = 1'b0;
  a_word = -1;
  a_last = -1;
  if (lead <= 0) begin
    send(p, b);
    b_sent = 1'b1;
  end
  for (int n = 0; n < 600 && (a_last < 0 || b.addr_time < 0); n++) begin
    @(posedge clk);
    if (a_word < 0 && phy_rddata_valid[s_a] === 1'b1) a_word = cycle;
    if (a_last < 0 && a.r_seen == a.beats) a_last = cycle;
    if (!b_sent && cycle - start >= lead) begin
      send(p, b);
      b_sent = 1'b1;
    end
  end
  drain(3000);
  dual_race_reads += 2;
  a_ar = a.addr_time;
  b_ar = b.addr_time;
  check(a.r_seen == a.beats && b.r_seen == b.beats, $sformatf(
        "p%0d id 0x%02h: %0d and %0d of 2 R beats for lines 0x%0h and 0x%0h", p, id, a.r_seen,
        b.r_seen, line_a, line_b));
endtask

// Port p reads line A on subchannel s_a and then line B of the same ID on s_b, with B's AR
// handshake swept over the cycles around A's return: from before A's read word reaches the
// PHY side to four cycles after A's last R beat. Every pair of lines holds its own data, and
// the scoreboard matches each R beat of the ID to the oldest open read, so B's data ahead of
// A's fails on the bytes, and a B left out of its ID's chain fails the drain.
task automatic dual_race_sweep(int unsigned k, int unsigned s_a, int unsigned s_b);
  localparam int unsigned Cols = 16;
  localparam int Late = 4;
  longint unsigned line_a[Cols];
  longint unsigned line_b[Cols];
  bit seen[int];
  int p;
  bit [7:0] id;
  int unsigned trial;
  int early;
  int lead_base;
  int word_gap;
  int missed;
  string offsets;
  longint a_ar;
  longint a_word;
  longint a_last;
  longint b_ar;
  p = k % NumPorts;
  id = 8'(16 * k + 3);
  for (int c = 0; c < int'(Cols); c++) begin
    line_a[c] = dual_line_of(s_a, k % 8, 1, 17'h2A0 + k, c);
    line_b[c] = dual_line_of(s_b, k % 8, 1, 17'h2A0 + k, 64 + c);
  end

  // Distinct data, and the rows left open
  for (int c = 0; c < int'(Cols); c++) begin
    send(p, dual_write_data(p, line_a[c], dual_random_line(), 8'h1));
    send(p, dual_write_data(p, line_b[c], dual_random_line(), 8'h1));
  end
  drain();
  dual_settle();

  // B long after A gives A's own timing. We take the shorter of two runs, because a refresh
  // can delay either.
  lead_base = 0;
  word_gap = 0;
  for (int n = 0; n < 2; n++) begin
    dual_race_trial(p, line_a[n], line_b[n], id, s_a, 80, a_ar, a_word, a_last, b_ar);
    check(a_word >= 0 && a_word <= a_last, $sformatf(
          "p%0d: no read word on s%0d before the last R beat", p, s_a));
    if (n == 0 || int'(a_last - a_ar) < lead_base) begin
      lead_base = int'(a_last - a_ar);
      word_gap = (a_word >= 0 && a_word <= a_last) ? int'(a_last - a_word) : 5;
    end
  end
  early = -word_gap - 1;
  if (early > -6) early = -6;
  if (early < -16) early = -16;
  $display("dual_return_race p%0d s%0d then s%0d: AR to last R beat %0d cycles, read word at the PHY %0d cycles before it",
           p, s_a, s_b, lead_base, word_gap);

  // Each offset of B's AR from A's last beat, aimed at and corrected up to four times
  trial = 2;
  for (int target = early; target <= Late; target++) begin
    int lead;
    lead = lead_base + target;
    for (int attempt = 0; attempt < 4 && !seen.exists(target); attempt++) begin
      int offset;
      dual_race_trial(p, line_a[trial % Cols], line_b[trial % Cols], id, s_a, lead, a_ar, a_word,
                      a_last, b_ar);
      trial++;
      offset = int'(b_ar - a_last);
      seen[offset] = 1'b1;
      lead += target - offset;
    end
  end

  offsets = "";
  missed = 0;
  for (int offset = early; offset <= Late; offset++) begin
    if (seen.exists(offset)) offsets = {offsets, $sformatf(" %0d", offset)};
    else if (offset >= -3 && offset <= 3) missed++;
  end
  $display("dual_return_race p%0d s%0d then s%0d: %0d trials, B's AR at%s cycles from A's last beat",
           p, s_a, s_b, trial, offsets);
  check(missed == 0, $sformatf(
        "scenario not reached: p%0d s%0d then s%0d missed %0d of the offsets -3 to 3", p, s_a,
        s_b, missed));
endtask

// Across the channels in both orders, within one channel, and on one subchannel, where B can
// take the slot and return entry that A has just left
task automatic test_dual_return_race();
  int unsigned pairs[6][2];
  longint beats_before;
  if (!dual_guard()) return;
  pairs = '{'{0, 2}, '{2, 0}, '{1, 3}, '{3, 1}, '{0, 1}, '{3, 3}};
  dual_reset_map();
  cfg.set_reference_refresh();
  dual_bring_up();
  program_page(0, 8);
  beats_before = sb.n_r_beats;
  dual_race_reads = 0;
  foreach (pairs[k]) dual_race_sweep(k, pairs[k][0], pairs[k][1]);
  check(sb.n_r_beats - beats_before == 2 * dual_race_reads, $sformatf(
        "%0d R beats for %0d single-line reads", sb.n_r_beats - beats_before, dual_race_reads));
endtask

// ---------------------------------------------------------------------------
// Dispatch of this file's tests
// ---------------------------------------------------------------------------

`define CMB_DUAL_TEST(name, run) \
  `CMB_TOP_TEST(name, cycle_budget = 200_000; pwr_clear_counts(); dual_watch_clear(); run)

`CMB_DUAL_TEST("dual_map_full", test_dual_map_full())
`CMB_DUAL_TEST("dual_same_id_split", test_dual_same_id_split())
`CMB_DUAL_TEST("dual_outstanding_32", test_dual_outstanding_32())
`CMB_DUAL_TEST("dual_return_four", test_dual_return_four())
`CMB_DUAL_TEST("dual_partial_fetch", test_dual_partial_fetch())
`CMB_DUAL_TEST("dual_cap_rotate", test_dual_cap_rotate())
`CMB_DUAL_TEST("dual_all_ports_write", test_dual_all_ports_write())
`CMB_DUAL_TEST("dual_list_power", test_dual_list_power())
`CMB_DUAL_TEST("dual_reset_midburst_sr", test_dual_reset_midburst_sr())
`CMB_DUAL_TEST("dual_reset_alone", test_dual_reset_alone())
`CMB_DUAL_TEST("dual_device_fault", test_dual_device_fault())
`CMB_DUAL_TEST("dual_map_refused", test_dual_map_refused())
`CMB_DUAL_TEST("dual_return_race", test_dual_return_race())
