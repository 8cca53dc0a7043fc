// Register settings the testbench programs, and its own copy of the address map

// sc is the subchannel index over the whole block (2 * channel + local subchannel)
typedef struct {
  int unsigned ch;
  int unsigned sc;
  int unsigned bg;
  int unsigned ba;
  int unsigned row;
  int unsigned col;
} cmb_dram_addr_t;

class cmb_tb_cfg;
  bit          edge_build;
  int unsigned channels;
  int unsigned num_ports;
  int unsigned num_sc;
  int unsigned addr_w;
  int unsigned col_bits;
  int unsigned row_bits;
  cmb_rng      rng;

  // Timings in tCK, in register order
  int unsigned tim[NumTimingRegs];
  int unsigned occ[NumCmdCodes];
  // PHY delays of channel 0 (PHY_DLY) and channel 1 (PHY_DLY1)
  int unsigned rd_lat;
  int unsigned wr_dly;
  int unsigned rd_lat1;
  int unsigned wr_dly1;

  // Address map
  int unsigned sc_sel;
  int unsigned bg_sel[BgW];
  int unsigned ba_sel[BaW];
  int unsigned col_sel[ColLineW];
  int unsigned row_sel[RowW];
  int unsigned sc_xor;
  int unsigned ch_sel;
  int unsigned ch_xor;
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

  function new(bit edge_build, int unsigned channels = 1);
    this.edge_build = edge_build;
    this.channels = channels;
    num_ports = build_ports(edge_build, channels);
    num_sc = build_subchannels(channels);
    addr_w = build_axi_addr_w(channels);
    col_bits = edge_build ? 6 : 7;
    row_bits = (channels > 1) ? 17 : 16;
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
    rd_lat1 = 8;
    wr_dly1 = 6;
    set_reset_map();
    ref_enable = 1'b0;
    ref_postpone = 2;
    ref_pullin = 2;
    ref_interval = 1300;
  endfunction

  // The channel bit sits just above the subchannel bit in the two-channel build, and selects
  // the constant zero elsewhere
  function void set_reset_map();
    int unsigned base;
    sc_sel = 0;
    ch_sel = (channels > 1) ? 1 : 31;
    base = channels;
    for (int i = 0; i < ColLineW; i++) col_sel[i] = (i < col_bits) ? base + i : 31;
    base += col_bits;
    for (int i = 0; i < BgW; i++) bg_sel[i] = base + i;
    for (int i = 0; i < BaW; i++) ba_sel[i] = base + BgW + i;
    for (int i = 0; i < RowW; i++) row_sel[i] = (i < row_bits) ? base + BgW + BaW + i : 31;
    sc_xor = 0;
    ch_xor = 0;
    foreach (bg_xor[i]) bg_xor[i] = 0;
    foreach (ba_xor[i]) ba_xor[i] = 0;
    capacity = (channels > 1) ? 64'd1 << 31 : edge_build ? 64'd1 << 28 : 64'd1 << 29;
  endfunction

  // A permuted map with XOR hashing, still a bijection over the capacity
  function void set_hashed_map();
    int unsigned bits[$];
    int unsigned used;
    int unsigned row_mask;
    set_reset_map();
    used = channels + col_bits + BgW + BaW + row_bits;
    row_mask = (1 << row_bits) - 1;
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
    for (int i = 0; i < int'(row_bits); i++) row_sel[i] = bits.pop_front();
    sc_xor = rng.next() & row_mask;
    foreach (bg_xor[i]) bg_xor[i] = rng.next() & row_mask;
    foreach (ba_xor[i]) ba_xor[i] = rng.next() & row_mask;
    // Drawn last, so the single-channel builds keep their maps
    if (channels > 1) begin
      ch_sel = bits.pop_front();
      ch_xor = rng.next() & row_mask;
    end
  endfunction

  function void set_reference_refresh();
    ref_enable = 1'b1;
    ref_postpone = 2;
    ref_pullin = 2;
    ref_interval = 1300;
  endfunction

  function int unsigned rd_lat_of(int unsigned ch);
    return (ch == 0) ? rd_lat : rd_lat1;
  endfunction

  function int unsigned wr_dly_of(int unsigned ch);
    return (ch == 0) ? wr_dly : wr_dly1;
  endfunction

  // Every subchannel of the build, as a command list mask
  function int unsigned all_sc();
    return (1 << num_sc) - 1;
  endfunction

  // Address map. Select 31 is the constant zero; 30 reads line bit 30, which is zero in the
  // single-channel builds because their lines have 30 bits.
  static function bit pick(longint unsigned line, int unsigned sel);
    return (sel < 31) ? line[sel] : 1'b0;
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
    a.ch = (channels > 1) ? 32'(pick(line, ch_sel) ^ (^(row & RowW'(ch_xor)))) : 0;
    a.sc = 2 * a.ch + 32'(pick(line, sc_sel) ^ (^(row & RowW'(sc_xor))));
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
    for (int i = 0; i < RowW; i++) if (row_sel[i] < 31) line[row_sel[i]] = r[i];
    for (int i = 0; i < ColLineW; i++) if (col_sel[i] < 31) line[col_sel[i]] = col[i];
    for (int i = 0; i < BgW; i++)
    if (bg_sel[i] < 31) line[bg_sel[i]] = bg[i] ^ (^(r & RowW'(bg_xor[i])));
    for (int i = 0; i < BaW; i++)
    if (ba_sel[i] < 31) line[ba_sel[i]] = ba[i] ^ (^(r & RowW'(ba_xor[i])));
    if (sc_sel < 31) line[sc_sel] = sc[0] ^ (^(r & RowW'(sc_xor)));
    if (channels > 1 && ch_sel < 31) line[ch_sel] = sc[1] ^ (^(r & RowW'(ch_xor)));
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
