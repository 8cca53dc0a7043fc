// Register settings the testbench programs, and its own copy of the address map

typedef struct {
  int unsigned sc;
  int unsigned bg;
  int unsigned ba;
  int unsigned row;
  int unsigned col;
} cmb_dram_addr_t;

class cmb_tb_cfg;
  bit          edge_build;
  int unsigned num_ports;
  int unsigned col_bits;
  cmb_rng      rng;

  // Timings in tCK, in register order
  int unsigned tim[NumTimingRegs];
  int unsigned occ[NumCmdCodes];
  int unsigned rd_lat;
  int unsigned wr_dly;

  // Address map
  int unsigned sc_sel;
  int unsigned bg_sel[BgW];
  int unsigned ba_sel[BaW];
  int unsigned col_sel[ColLineW];
  int unsigned row_sel[RowW];
  int unsigned sc_xor;
  int unsigned bg_xor[BgW];
  int unsigned ba_xor[BaW];
  longint unsigned capacity;

  // Refresh
  bit          ref_enable;
  int unsigned ref_postpone;
  int unsigned ref_pullin;
  int unsigned ref_interval;

  // Names the DIMM model uses for the timing registers
  static string tim_name[NumTimingRegs] = '{
      "tRCD", "tRP", "tRAS", "tRC", "tRRD_S", "tRRD_L", "tCCD_S", "tCCD_L", "tWTR_S", "tWTR_L",
      "tFAW", "tRTP", "tWR", "tRFC_AB", "tRFC_SB", "tRTW", "tCWL", "tXS", "tXP", "tREFSBRD"
  };
  static int unsigned tim_reset[NumTimingRegs] = '{
      43, 43, 86, 128, 8, 14, 8, 14, 7, 27, 36, 20, 80, 787, 347, 14, 42, 814, 20, 80
  };

  function new(bit edge_build);
    this.edge_build = edge_build;
    num_ports = edge_build ? 2 : 4;
    col_bits = edge_build ? 6 : 7;
    rng = new(1);
    set_reset_values();
  endfunction

  function void set_reset_values();
    foreach (tim[i]) tim[i] = tim_reset[i];
    foreach (occ[c]) occ[c] = 1;
    occ[CMD_ACT] = 2;
    occ[CMD_RD] = 2;
    occ[CMD_WR] = 2;
    occ[CMD_MRW] = 2;
    rd_lat = 8;
    wr_dly = 6;
    set_reset_map();
    ref_enable = 1'b0;
    ref_postpone = 2;
    ref_pullin = 2;
    ref_interval = 1300;
  endfunction

  function void set_reset_map();
    int unsigned base;
    sc_sel = 0;
    for (int i = 0; i < ColLineW; i++) col_sel[i] = (i < col_bits) ? 1 + i : 31;
    base = 1 + col_bits;
    for (int i = 0; i < BgW; i++) bg_sel[i] = base + i;
    for (int i = 0; i < BaW; i++) ba_sel[i] = base + BgW + i;
    for (int i = 0; i < RowW; i++) row_sel[i] = (i < 16) ? base + BgW + BaW + i : 31;
    sc_xor = 0;
    foreach (bg_xor[i]) bg_xor[i] = 0;
    foreach (ba_xor[i]) ba_xor[i] = 0;
    capacity = edge_build ? 64'd1 << 28 : 64'd1 << 29;
  endfunction

  // A permuted map with XOR hashing, still a bijection over the capacity
  function void set_hashed_map();
    int unsigned bits[$];
    int unsigned used;
    set_reset_map();
    used = 1 + col_bits + BgW + BaW + 16;
    for (int i = 0; i < int'(used); i++) bits.push_back(i);
    for (int i = int'(used) - 1; i > 0; i--) begin
      int unsigned j;
      int unsigned held;
      j = rng.range(i);
      held = bits[i];
      bits[i] = bits[j];
      bits[j] = held;
    end
    sc_sel = bits.pop_front();
    for (int i = 0; i < int'(col_bits); i++) col_sel[i] = bits.pop_front();
    for (int i = 0; i < BgW; i++) bg_sel[i] = bits.pop_front();
    for (int i = 0; i < BaW; i++) ba_sel[i] = bits.pop_front();
    for (int i = 0; i < 16; i++) row_sel[i] = bits.pop_front();
    sc_xor = rng.next() & 17'h0FFFF;
    foreach (bg_xor[i]) bg_xor[i] = rng.next() & 17'h0FFFF;
    foreach (ba_xor[i]) ba_xor[i] = rng.next() & 17'h0FFFF;
  endfunction

  function void set_reference_refresh();
    ref_enable = 1'b1;
    ref_postpone = 2;
    ref_pullin = 2;
    ref_interval = 1300;
  endfunction

  // Address map
  static function bit pick(longint unsigned line, int unsigned sel);
    return (sel < 30) ? line[sel] : 1'b0;
  endfunction

  function cmb_dram_addr_t map_line(longint unsigned line);
    cmb_dram_addr_t a;
    bit [RowW-1:0] row;
    bit [BgW-1:0] bg;
    bit [BaW-1:0] ba;
    bit [ColLineW-1:0] col;
    for (int i = 0; i < RowW; i++) row[i] = pick(line, row_sel[i]);
    for (int i = 0; i < ColLineW; i++) col[i] = pick(line, col_sel[i]);
    for (int i = 0; i < BgW; i++) bg[i] = pick(line, bg_sel[i]) ^ (^(row & RowW'(bg_xor[i])));
    for (int i = 0; i < BaW; i++) ba[i] = pick(line, ba_sel[i]) ^ (^(row & RowW'(ba_xor[i])));
    a.sc = pick(line, sc_sel) ^ (^(row & RowW'(sc_xor)));
    a.bg = bg;
    a.ba = ba;
    a.row = row;
    a.col = col;
    return a;
  endfunction

  // Inverse of the map for directed tests; every selector must name its own bit
  function longint unsigned line_of(int unsigned sc, int unsigned bg, int unsigned ba,
                                    int unsigned row, int unsigned col);
    longint unsigned line;
    bit [RowW-1:0] r;
    cmb_dram_addr_t check;
    line = 0;
    r = RowW'(row);
    for (int i = 0; i < RowW; i++) if (row_sel[i] < 30) line[row_sel[i]] = r[i];
    for (int i = 0; i < ColLineW; i++) if (col_sel[i] < 30) line[col_sel[i]] = col[i];
    for (int i = 0; i < BgW; i++)
    if (bg_sel[i] < 30) line[bg_sel[i]] = bg[i] ^ (^(r & RowW'(bg_xor[i])));
    for (int i = 0; i < BaW; i++)
    if (ba_sel[i] < 30) line[ba_sel[i]] = ba[i] ^ (^(r & RowW'(ba_xor[i])));
    if (sc_sel < 30) line[sc_sel] = sc[0] ^ (^(r & RowW'(sc_xor)));
    check = map_line(line);
    if (check.sc != sc || check.bg != bg || check.ba != ba || check.row != row || check.col != col)
      $fatal(1, "line_of: no line maps to sc%0d bg%0d ba%0d row 0x%0h col %0d", sc, bg, ba, row,
             col);
    return line;
  endfunction

  // One key per DRAM line, for matching commands on the PHY side
  static function longint unsigned dram_key(int unsigned sc, int unsigned bg, int unsigned ba,
                                            int unsigned row, int unsigned col);
    return (longint'(sc) << 40) | (longint'(bg) << 37) | (longint'(ba) << 35) | (longint'(row) << 8)
        | longint'(col);
  endfunction

  function longint unsigned line_key(longint unsigned line);
    cmb_dram_addr_t a;
    a = map_line(line);
    return dram_key(a.sc, a.bg, a.ba, a.row, a.col);
  endfunction

  // Register words
  function int unsigned sel_word(int unsigned s0, int unsigned s1, int unsigned s2,
                                 int unsigned s3);
    return (s0 & 31) | ((s1 & 31) << 8) | ((s2 & 31) << 16) | ((s3 & 31) << 24);
  endfunction

  function int unsigned occ_word(int unsigned index);
    int unsigned w;
    w = 0;
    for (int k = 0; k < 8; k++)
    if (8 * index + k < NumCmdCodes) w |= (occ[8*index+k] & 15) << (4 * k);
    return w;
  endfunction

  function int unsigned row_word(int unsigned index);
    int unsigned s[4];
    for (int k = 0; k < 4; k++) s[k] = (4 * index + k < RowW) ? row_sel[4*index+k] : 0;
    return sel_word(s[0], s[1], s[2], s[3]);
  endfunction
endclass
