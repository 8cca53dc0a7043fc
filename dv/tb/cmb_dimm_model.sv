// Behavioural DDR5 subchannel behind its PHY: timing checker, sparse storage and fault injection
module cmb_dimm_model #(
    parameter bit          Edge    = 1'b0,
    parameter int unsigned ScIndex = 0
) (
    input  logic                                 clk,
    input  logic                                 dram_reset_n,
    input  logic                                 ctrl_reset_n,
    input  cmb_pkg::cmb_slot_vec_t               phy_slot,
    input  logic         [cmb_pkg::PhyDataW-1:0] phy_wrdata,
    input  logic                                 phy_wrdata_valid,
    output logic         [cmb_pkg::PhyDataW-1:0] phy_rddata,
    output logic                                 phy_rddata_valid
);
  import cmb_pkg::*;

  typedef logic [PhyDataW-1:0] word_t;
  typedef longint tck_t;
  typedef enum int {
    Awake,
    SelfRefresh,
    PowerDown
  } power_e;

  // A time long enough ago that every check against it passes
  localparam longint Never = -64'sd1_000_000_000;
  localparam int unsigned NumDevices = Edge ? 5 : 10;

  typedef struct {
    longint      due;
    int unsigned key;
    int unsigned id;
    bit          reset_seen;
    bit          scrub;
  } write_rec_t;

  typedef struct {
    longint      due;
    int unsigned key;
    word_t       word;
    int          source;
  } read_rec_t;

  typedef struct {
    int unsigned key;
    int unsigned generation;
    int unsigned first_bit[8];
    byte unsigned value;
  } flip_rec_t;

  // Programmed timings (tCK), reference set by default
  longint t_rcd = 43;
  longint t_rp = 43;
  longint t_ras = 86;
  longint t_rc = 128;
  longint t_rrd_s = 8;
  longint t_rrd_l = 14;
  longint t_ccd_s = 8;
  longint t_ccd_l = 14;
  longint t_wtr_s = 7;
  longint t_wtr_l = 27;
  longint t_faw = 36;
  longint t_rtp = 20;
  longint t_wr = 80;
  longint t_rfc_ab = 787;
  longint t_rfc_sb = 347;
  longint t_rtw = 16;
  longint t_cwl = 42;
  longint t_xs = 814;
  longint t_xp = 20;
  longint t_refsbrd = 80;

  // POWER_TIM resets to 0, which keeps no minimum
  longint t_pd = 0;
  longint t_cssr = 0;

  // PHY delays, refresh and row hammer (controller cycles)
  int unsigned rd_lat = 8;
  int unsigned wr_dly = 8;
  int unsigned ref_interval = 1300;
  int unsigned ref_postpone = 2;
  bit ref_check = 1'b0;
  bit ref_same_bank = 1'b0;
  int unsigned rh_block = 0;
  int unsigned rh_ref_dec = 1 << RhCountW;
  int unsigned rh_rfm_dec = 1 << RhCountW;
  bit check_on = 1'b1;
  int unsigned occ[NumCmdCodes];

  // Bank, bank group and subchannel history
  bit bank_open[NumBanks];
  logic [RowW-1:0] bank_row[NumBanks];
  longint bank_act[NumBanks];
  longint bank_rd[NumBanks];
  longint bank_wr[NumBanks];
  longint bank_pre[NumBanks];
  string bank_pre_cmd[NumBanks];
  longint group_act[NumBg];
  longint group_rd[NumBg];
  longint group_wr[NumBg];
  longint last_rd = Never;
  longint last_srx = Never;
  longint srx_hold_end = Never;
  longint last_pdx = Never;
  longint last_pde = Never;
  longint last_sre = Never;
  longint last_refsb[4];
  string last_refsb_cmd[4];
  longint faw_window[$];
  power_e power = Awake;

  // Refresh or RFM in progress per bank
  longint bank_ref_tck[NumBanks];
  longint bank_ref_len[NumBanks];
  string bank_ref_rule[NumBanks];
  string bank_ref_cmd[NumBanks];
  bit bank_ref_all[NumBanks];

  // Refresh debt, in whole rounds in same-bank mode
  longint ref_count_cycles = 0;
  int ref_debt = 0;
  int unsigned ref_debt_max = 0;
  int unsigned refabs = 0;
  int unsigned refsb_rounds = 0;
  bit round_done[4];

  // Rolling activation counts, and the highest each reached
  int unsigned bank_acts[NumBanks];
  int unsigned bank_acts_max[NumBanks];
  int unsigned bank_acts_total[NumBanks];

  // Storage and data in flight
  word_t mem[int unsigned];
  bit line_undef[int unsigned];
  int unsigned line_gen[int unsigned];
  write_rec_t write_q[$];
  read_rec_t read_q[$];
  int unsigned write_pending_id[int unsigned];
  int unsigned write_refs[int unsigned];
  word_t write_words[int unsigned];
  int unsigned next_write_id = 0;
  word_t last_read_word[int unsigned];
  int unsigned scrub_expect[int unsigned];
  int unsigned scrub_writes_checked = 0;
  flip_rec_t flips[$];
  bit device_stuck[NumDevices];
  byte unsigned device_value[NumDevices];

  // Bookkeeping
  longint cycle = 0;
  longint last_rd_cycle = -1;
  longint last_wr_cycle = -1;
  int unsigned total_violations = 0;
  int unsigned rule_hits[string];
  int unsigned cmd_counts[NumCmdCodes];
  bit trace_commands;

  initial begin
    trace_commands = $test$plusargs("CMDTRACE");
    for (int b = 0; b < NumBanks; b++) begin
      bank_open[b] = 1'b0;
      bank_row[b] = '0;
      bank_act[b] = Never;
      bank_rd[b] = Never;
      bank_wr[b] = Never;
      bank_pre[b] = Never;
      bank_pre_cmd[b] = "PRE";
      bank_ref_tck[b] = Never;
      bank_ref_len[b] = 0;
      bank_ref_rule[b] = "tRFC_AB";
      bank_ref_cmd[b] = "REFAB";
      bank_ref_all[b] = 1'b0;
      bank_acts[b] = 0;
      bank_acts_max[b] = 0;
      bank_acts_total[b] = 0;
    end
    for (int i = 0; i < 4; i++) begin
      round_done[i] = 1'b0;
      last_refsb[i] = Never;
      last_refsb_cmd[i] = "REFSB";
    end
    for (int g = 0; g < NumBg; g++) begin
      group_act[g] = Never;
      group_rd[g] = Never;
      group_wr[g] = Never;
    end
    for (int c = 0; c < NumCmdCodes; c++) begin
      occ[c] = 1;
      cmd_counts[c] = 0;
    end
    occ[CMD_ACT] = 2;
    occ[CMD_RD] = 2;
    occ[CMD_WR] = 2;
    occ[CMD_MRW] = 2;
    for (int d = 0; d < NumDevices; d++) begin
      device_stuck[d] = 1'b0;
      device_value[d] = 8'h00;
    end
    phy_rddata = '0;
    phy_rddata_valid = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Testbench access
  // ---------------------------------------------------------------------------

  function void set_param(string name, int unsigned value);
    if (name.len() > 4 && name.substr(0, 3) == "OCC_") begin
      int code;
      code = name.substr(4, name.len() - 1).atoi();
      if (code < 0 || code >= NumCmdCodes) $fatal(1, "dimm sc%0d: no command code in %s", ScIndex, name);
      occ[code] = value;
      return;
    end
    case (name)
      "tRCD": t_rcd = tck_t'(value);
      "tRP": t_rp = tck_t'(value);
      "tRAS": t_ras = tck_t'(value);
      "tRC": t_rc = tck_t'(value);
      "tRRD_S": t_rrd_s = tck_t'(value);
      "tRRD_L": t_rrd_l = tck_t'(value);
      "tCCD_S": t_ccd_s = tck_t'(value);
      "tCCD_L": t_ccd_l = tck_t'(value);
      "tWTR_S": t_wtr_s = tck_t'(value);
      "tWTR_L": t_wtr_l = tck_t'(value);
      "tFAW": t_faw = tck_t'(value);
      "tRTP": t_rtp = tck_t'(value);
      "tWR": t_wr = tck_t'(value);
      "tRFC_AB": t_rfc_ab = tck_t'(value);
      "tRFC_SB": t_rfc_sb = tck_t'(value);
      "tRTW": t_rtw = tck_t'(value);
      "tCWL": t_cwl = tck_t'(value);
      "tXS": t_xs = tck_t'(value);
      "tXP": t_xp = tck_t'(value);
      "tPD": t_pd = tck_t'(value);
      "tCSSR": t_cssr = tck_t'(value);
      "tREFSBRD": t_refsbrd = tck_t'(value);
      "RD_LAT": begin
        if (value < 1) $fatal(1, "dimm sc%0d: RD_LAT must be at least 1", ScIndex);
        rd_lat = value;
      end
      "WR_DLY": begin
        if (value < 1) $fatal(1, "dimm sc%0d: WR_DLY must be at least 1", ScIndex);
        wr_dly = value;
      end
      "REFI": ref_interval = value;
      "POSTPONE": ref_postpone = value;
      "REF_CHECK": begin
        // Counting and its maximum restart on every enable, so the testbench can align them with the controller
        if (value != 0 && !ref_check) begin
          ref_count_cycles = 0;
          ref_debt = 0;
          ref_debt_max = 0;
        end
        ref_check = (value != 0);
      end
      "REF_SAME_BANK": ref_same_bank = (value != 0);
      "RH_BLOCK": rh_block = value;
      "RH_REF_DEC": rh_ref_dec = value;
      "RH_RFM_DEC": rh_rfm_dec = value;
      "CHECK": check_on = (value != 0);
      default: $fatal(1, "dimm sc%0d: unknown parameter %s", ScIndex, name);
    endcase
  endfunction

  function int unsigned violations();
    return total_violations;
  endfunction

  function int unsigned violations_of(string rule);
    return rule_hits.exists(rule) ? rule_hits[rule] : 0;
  endfunction

  function void clear_violations();
    total_violations = 0;
    rule_hits.delete();
  endfunction

  function void inject_symbol(int unsigned bg, int unsigned ba, int unsigned row, int unsigned col,
                              int unsigned codeword, int unsigned position,
                              byte unsigned xor_value);
    int unsigned key;
    word_t word;
    flip_rec_t flip;
    if (codeword > 7 || position > 9) $fatal(1, "dimm sc%0d: no symbol %0d of codeword %0d", ScIndex, position, codeword);
    key = line_key(bg, ba, row, col);
    word = mem.exists(key) ? mem[key] : '0;
    flip.key = key;
    flip.generation = line_gen.exists(key) ? line_gen[key] : 0;
    flip.value = xor_value;
    for (int i = 0; i < 8; i++) begin
      flip.first_bit[i] = symbol_bit(codeword, position, i);
      word[flip.first_bit[i]] ^= xor_value[i];
    end
    mem[key] = word;
    flips.push_back(flip);
  endfunction

  function void inject_device(int unsigned device, byte unsigned stuck_value, bit enable);
    if (device >= NumDevices) $fatal(1, "dimm sc%0d: no device %0d", ScIndex, device);
    device_stuck[device] = enable;
    device_value[device] = stuck_value;
  endfunction

  // Symbol flips are undone only on lines that were not written since, because a write replaces them
  function void clear_faults();
    for (int d = 0; d < NumDevices; d++) device_stuck[d] = 1'b0;
    foreach (flips[f]) begin
      int unsigned generation;
      word_t word;
      generation = line_gen.exists(flips[f].key) ? line_gen[flips[f].key] : 0;
      if (generation != flips[f].generation) continue;
      word = mem[flips[f].key];
      for (int i = 0; i < 8; i++) word[flips[f].first_bit[i]] ^= flips[f].value[i];
      mem[flips[f].key] = word;
    end
    flips.delete();
  endfunction

  // A WR that the monitor found to be a scrub: its word must be the corrected data of the
  // last RD returned for the line, with fresh check symbols. The monitor sees a slot at the
  // falling edge before this model takes it, so the mark waits for the WR here.
  function void expect_scrub_write(int unsigned bg, int unsigned ba, int unsigned row,
                                   int unsigned col);
    int unsigned key;
    key = line_key(bg, ba, row, col);
    if (scrub_expect.exists(key)) scrub_expect[key]++;
    else scrub_expect[key] = 1;
  endfunction

  // RS(10,8) arithmetic over GF(2^8) with polynomial 0x11D, kept here so that the model
  // stands alone in its self-test
  function automatic byte unsigned gf_mul(byte unsigned a, byte unsigned b);
    byte unsigned p;
    p = 0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) p ^= a;
      a = a[7] ? byte'((a << 1) ^ 8'h1D) : byte'(a << 1);
    end
    return p;
  endfunction

  function automatic byte unsigned word_symbol(word_t word, int unsigned k, int unsigned j);
    byte unsigned s;
    for (int i = 0; i < 8; i++) s[i] = word[symbol_bit(k, j, i)];
    return s;
  endfunction

  // Codeword k of the word with a single-symbol error corrected, and whether it read clean
  function automatic void correct_codeword(word_t word, int unsigned k, output byte unsigned c[10],
                                           output bit clean);
    byte unsigned s0;
    byte unsigned s1;
    byte unsigned alpha;
    s0 = 0;
    s1 = 0;
    alpha = 1;
    for (int j = 0; j < 10; j++) begin
      c[j] = word_symbol(word, k, j);
      s0 ^= c[j];
      s1 ^= gf_mul(c[j], alpha);
      alpha = gf_mul(alpha, 8'h02);
    end
    clean = (s0 == 0 && s1 == 0);
    alpha = 1;
    for (int j = 0; j < 10; j++) begin
      if (s0 != 0 && s1 == gf_mul(alpha, s0)) c[j] ^= s0;
      alpha = gf_mul(alpha, 8'h02);
    end
  endfunction

  function void check_scrub_word(int unsigned key, word_t word);
    scrub_writes_checked++;
    if (!last_read_word.exists(key)) begin
      violate("SCRUB_NO_RD", $sformatf("scrub word in cycle %0d for a line never read", cycle));
      return;
    end
    for (int k = 0; k < 8; k++) begin
      byte unsigned written[10];
      byte unsigned expected[10];
      bit clean;
      bit read_clean;
      correct_codeword(word, k, written, clean);
      correct_codeword(last_read_word[key], k, expected, read_clean);
      if (!clean)
        violate("SCRUB_CW", $sformatf("scrub word in cycle %0d: codeword %0d not clean", cycle, k));
      for (int j = 2; j < 10; j++)
        if (word_symbol(word, k, j) != expected[j])
          violate("SCRUB_DATA", $sformatf(
                  "scrub word in cycle %0d: codeword %0d position %0d is 0x%02h, corrected read gave 0x%02h",
                  cycle, k, j, word_symbol(word, k, j), expected[j]));
    end
  endfunction

  function bit line_written(int unsigned bg, int unsigned ba, int unsigned row, int unsigned col);
    return line_gen.exists(line_key(bg, ba, row, col));
  endfunction

  function bit line_undefined(int unsigned bg, int unsigned ba, int unsigned row, int unsigned col);
    int unsigned key;
    key = line_key(bg, ba, row, col);
    return line_undef.exists(key) && line_undef[key];
  endfunction

  function void peek_line(int unsigned bg, int unsigned ba, int unsigned row, int unsigned col,
                          output logic [639:0] word);
    int unsigned key;
    key = line_key(bg, ba, row, col);
    word = mem.exists(key) ? mem[key] : '0;
  endfunction

  function int unsigned refresh_count();
    return refabs;
  endfunction

  function int unsigned max_debt_seen();
    return ref_debt_max;
  endfunction

  function int unsigned act_count(int unsigned bank);
    return bank < NumBanks ? bank_acts[bank] : 0;
  endfunction

  function int unsigned max_act_count(int unsigned bank);
    return bank < NumBanks ? bank_acts_max[bank] : 0;
  endfunction

  function int unsigned total_acts(int unsigned bank);
    return bank < NumBanks ? bank_acts_total[bank] : 0;
  endfunction

  function int refresh_debt();
    return ref_debt;
  endfunction

  // Cycles until an interval end next adds to the debt, or -1 while the debt is not counted
  function longint cycles_to_interval_end();
    if (!ref_check || ref_interval == 0) return -1;
    return longint'(ref_interval) - ref_count_cycles;
  endfunction

  function int unsigned refsb_round_count();
    return refsb_rounds;
  endfunction

  function bit round_partly_done();
    return round_done[0] || round_done[1] || round_done[2] || round_done[3];
  endfunction

  function bit any_bank_open();
    foreach (bank_open[b]) if (bank_open[b]) return 1'b1;
    return 1'b0;
  endfunction

  function bit asleep();
    return power != Awake;
  endfunction

  function int unsigned command_count(int unsigned code);
    return code < NumCmdCodes ? cmd_counts[code] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned line_key(int unsigned bg, int unsigned ba, int unsigned row,
                                           int unsigned col);
    return (((bg % NumBg) * 4 + (ba % 4)) << (RowW + ColLineW)) | ((row % (1 << RowW)) << ColLineW)
        | (col % (1 << ColLineW));
  endfunction

  // Bit i of symbol j of codeword k in the 640-bit word
  function automatic int unsigned symbol_bit(int unsigned k, int unsigned j, int unsigned i);
    int unsigned device;
    int unsigned lane;
    if (!Edge) begin
      device = (j >= 2) ? j - 2 : 8 + j;
      return DramBeatW * (2 * k + i / 4) + 4 * device + i % 4;
    end
    if (j < 2) return DramBeatW * (2 * k + j) + 32 + i;
    lane = j - 2;
    return DramBeatW * (2 * k + lane / 4) + 8 * (lane % 4) + i;
  endfunction

  function automatic string cmd_name(cmb_cmd_e code);
    case (code)
      CMD_ACT: return "ACT";
      CMD_RD: return "RD";
      CMD_WR: return "WR";
      CMD_PRE: return "PRE";
      CMD_PREA: return "PREA";
      CMD_PRESB: return "PRESB";
      CMD_REFAB: return "REFAB";
      CMD_REFSB: return "REFSB";
      CMD_RFMAB: return "RFMAB";
      CMD_RFMSB: return "RFMSB";
      CMD_MRW: return "MRW";
      CMD_MPC: return "MPC";
      CMD_SRE: return "SRE";
      CMD_SRX: return "SRX";
      CMD_PDE: return "PDE";
      CMD_PDX: return "PDX";
      default: return $sformatf("code%0d", code);
    endcase
  endfunction

  function automatic string bank_name(int unsigned bank);
    return $sformatf("bg%0d ba%0d", bank / 4, bank % 4);
  endfunction

  function void violate(string rule, string detail);
    total_violations++;
    if (rule_hits.exists(rule)) rule_hits[rule]++;
    else rule_hits[rule] = 1;
    $display("DIMM VIOLATION [%0t] sc%0d %s: %s", $time, ScIndex, rule, detail);
  endfunction

  // One spacing rule between two commands, both in tCK
  function void need(string rule, string from_cmd, longint from_tck, string to_cmd, longint to_tck,
                     longint min_gap);
    if (!check_on || from_tck == Never) return;
    if (to_tck - from_tck < min_gap)
      violate(rule, $sformatf("%s at tCK %0d to %s at tCK %0d is %0d tCK, needs %0d", from_cmd,
                              from_tck, to_cmd, to_tck, to_tck - from_tck, min_gap));
  endfunction

  function automatic int latest_other_group(longint stamps[NumBg], int unsigned group);
    int best;
    best = -1;
    for (int g = 0; g < NumBg; g++)
      if (g != group && (best < 0 || stamps[g] > stamps[best])) best = g;
    return best;
  endfunction

  function void close_bank(int unsigned bank, longint tck, string command);
    string what;
    what = {command, " ", bank_name(bank)};
    need("tRAS", {"ACT ", bank_name(bank)}, bank_act[bank], what, tck, t_ras);
    need("tRTP", {"RD ", bank_name(bank)}, bank_rd[bank], what, tck, t_rtp);
    need("tWR", {"WR ", bank_name(bank)}, bank_wr[bank], what, tck, t_cwl + tck_t'(BurstTck) + t_wr);
    bank_open[bank] = 1'b0;
    bank_pre[bank] = tck;
    bank_pre_cmd[bank] = what;
  endfunction

  // Refresh-type commands need their banks closed and precharged for tRP
  function void refresh_banks_ready(bit bank_mask[NumBanks], longint tck, string what);
    int latest;
    latest = -1;
    for (int b = 0; b < NumBanks; b++) begin
      if (!bank_mask[b]) continue;
      if (bank_open[b]) begin
        violate("REF_OPEN", $sformatf("%s at tCK %0d with %s open", what, tck, bank_name(b)));
        bank_open[b] = 1'b0;
        bank_pre[b] = tck;
        bank_pre_cmd[b] = {what, " ", bank_name(b)};
      end else if (latest < 0 || bank_pre[b] > bank_pre[latest]) begin
        latest = b;
      end
    end
    if (latest >= 0) need("tRP", bank_pre_cmd[latest], bank_pre[latest], what, tck, t_rp);
  endfunction

  // Refresh-type commands keep their banks busy. A command to a busy bank is checked against
  // the refresh that ends last, so one late command is one violation. A precharge is held off
  // only by a same-bank refresh, which names PRE among the commands it holds.
  function void refresh_busy(bit bank_mask[NumBanks], longint tck, string what,
                             bit precharge = 1'b0);
    int latest;
    latest = -1;
    for (int b = 0; b < NumBanks; b++) begin
      if (!bank_mask[b] || bank_ref_tck[b] == Never || (precharge && bank_ref_all[b])) continue;
      if (latest < 0 || bank_ref_tck[b] + bank_ref_len[b] > bank_ref_tck[latest] + bank_ref_len[latest])
        latest = b;
    end
    if (latest >= 0)
      need(bank_ref_rule[latest], bank_ref_cmd[latest], bank_ref_tck[latest], what, tck,
           bank_ref_len[latest]);
  endfunction

  function void bank_busy(int unsigned bank, longint tck, string what, bit precharge = 1'b0);
    bit mask[NumBanks];
    for (int b = 0; b < NumBanks; b++) mask[b] = (b == int'(bank));
    refresh_busy(mask, tck, what, precharge);
  endfunction

  // tREFSBRD runs from a REFSB or RFMSB to a REFSB or RFMSB of another index
  function void refsb_to_other_index(int unsigned index, longint tck, string what);
    int latest;
    latest = -1;
    for (int i = 0; i < 4; i++)
      if (i != int'(index) && last_refsb[i] != Never && (latest < 0 || last_refsb[i] > last_refsb[latest]))
        latest = i;
    if (latest >= 0)
      need("tREFSBRD", last_refsb_cmd[latest], last_refsb[latest], what, tck, t_refsbrd);
  endfunction

  // tREFSBRD also runs from a REFSB or RFMSB to an ACT to any bank. When the latest one covers
  // the ACT's own index and tRFC_SB is not shorter, the tRFC_SB check already catches every
  // early ACT, so we skip it there and a late ACT counts once.
  function void refsb_to_act(int unsigned index, longint tck, string what);
    int latest;
    latest = -1;
    for (int i = 0; i < 4; i++)
      if (last_refsb[i] != Never && (latest < 0 || last_refsb[i] > last_refsb[latest])) latest = i;
    if (latest < 0 || (latest == int'(index) && t_rfc_sb >= t_refsbrd)) return;
    need("tREFSBRD", last_refsb_cmd[latest], last_refsb[latest], what, tck, t_refsbrd);
  endfunction

  function void start_refresh(bit bank_mask[NumBanks], longint tck, cmb_cmd_e code, string what);
    bit all_bank;
    all_bank = (code == CMD_REFAB || code == CMD_RFMAB);
    for (int b = 0; b < NumBanks; b++) begin
      if (!bank_mask[b]) continue;
      bank_ref_tck[b] = tck;
      bank_ref_len[b] = all_bank ? t_rfc_ab : t_rfc_sb;
      bank_ref_rule[b] = all_bank ? "tRFC_AB" : "tRFC_SB";
      bank_ref_cmd[b] = what;
      bank_ref_all[b] = all_bank;
    end
  endfunction

  // Rolling activation count: a refresh or RFM covering the bank subtracts its programmed
  // decrement, floored at zero. The count must never pass the blocking threshold.
  function void count_act(int unsigned bank, string what);
    if (bank_acts[bank] < (1 << RhCountW) - 1) bank_acts[bank]++;
    bank_acts_total[bank]++;
    if (bank_acts[bank] > bank_acts_max[bank]) bank_acts_max[bank] = bank_acts[bank];
    if (rh_block != 0 && bank_acts[bank] > rh_block)
      violate("RH_BLOCK", $sformatf("%s is activation %0d of %s, blocking threshold %0d", what,
                                    bank_acts[bank], bank_name(bank), rh_block));
  endfunction

  function void uncount(bit bank_mask[NumBanks], int unsigned amount);
    for (int b = 0; b < NumBanks; b++)
      if (bank_mask[b]) bank_acts[b] = (bank_acts[b] > amount) ? bank_acts[b] - amount : 0;
  endfunction

  // Same-bank rounds: an index gets its second REFsb only after all four had one
  function void refsb_round(int unsigned index, longint tck);
    if (!ref_same_bank)
      violate("REFSB_MODE", $sformatf("REFSB ba%0d at tCK %0d in all-bank refresh mode", index, tck));
    if (round_done[index])
      violate("REFSB_ORDER", $sformatf(
              "REFSB ba%0d at tCK %0d is its second before the round finished (done %b%b%b%b)",
              index, tck, round_done[3], round_done[2], round_done[1], round_done[0]));
    round_done[index] = 1'b1;
    if (round_done[0] && round_done[1] && round_done[2] && round_done[3]) begin
      for (int i = 0; i < 4; i++) round_done[i] = 1'b0;
      refsb_rounds++;
      if (ref_check) ref_debt--;
    end
  endfunction

  // A REFab pays one unit in either mode, and ends a partly done round
  function void refab_round();
    for (int i = 0; i < 4; i++) round_done[i] = 1'b0;
    if (ref_check) ref_debt--;
  endfunction

  // Self-refresh entry: every bank idle, no refresh running, no round split, debt below its limit
  function void enter_self_refresh(longint tck);
    bit mask[NumBanks];
    int latest;
    latest = -1;
    for (int b = 0; b < NumBanks; b++) begin
      mask[b] = 1'b1;
      if (bank_open[b] || bank_pre[b] > tck)
        violate("SRE_OPEN", $sformatf("SRE at tCK %0d with %s open", tck, bank_name(b)));
      else if (bank_pre[b] != Never && (latest < 0 || bank_pre[b] > bank_pre[latest])) latest = b;
    end
    if (latest >= 0) need("tRP", bank_pre_cmd[latest], bank_pre[latest], "SRE", tck, t_rp);
    refresh_busy(mask, tck, "SRE");
    if (ref_same_bank && round_partly_done())
      violate("SRE_ROUND", $sformatf("SRE at tCK %0d inside a same-bank round (done %b%b%b%b)",
                                     tck, round_done[3], round_done[2], round_done[1],
                                     round_done[0]));
    if (ref_check && ref_debt >= int'(ref_postpone))
      violate("SRE_DEBT", $sformatf("SRE at tCK %0d with %0d refreshes owed, limit %0d", tck,
                                    ref_debt, ref_postpone));
  endfunction

  // ---------------------------------------------------------------------------
  // Command execution
  // ---------------------------------------------------------------------------

  function void do_act(cmb_slot_t slot, longint tck);
    int unsigned bank;
    int unsigned group;
    int other;
    string what;
    bank = 32'({slot.bg, slot.ba});
    group = 32'(slot.bg);
    what = $sformatf("ACT %s row 0x%0h", bank_name(bank), slot.addr);
    if (bank_open[bank])
      violate("ACT_OPEN", $sformatf("%s at tCK %0d to a bank open since tCK %0d", what, tck,
                                    bank_act[bank]));
    need("tRC", {"ACT ", bank_name(bank)}, bank_act[bank], what, tck, t_rc);
    need("tRP", bank_pre_cmd[bank], bank_pre[bank], what, tck, t_rp);
    need("tRRD_L", $sformatf("ACT bg%0d", slot.bg), group_act[slot.bg], what, tck, t_rrd_l);
    other = latest_other_group(group_act, group);
    need("tRRD_S", $sformatf("ACT bg%0d", other), group_act[other], what, tck, t_rrd_s);
    if (faw_window.size() == 4) need("tFAW", "fourth previous ACT", faw_window[0], what, tck, t_faw);
    refsb_to_act(bank % 4, tck, what);
    bank_busy(bank, tck, what);

    bank_open[bank] = 1'b1;
    bank_row[bank] = slot.addr;
    bank_act[bank] = tck;
    group_act[slot.bg] = tck;
    faw_window.push_back(tck);
    if (faw_window.size() > 4) void'(faw_window.pop_front());
    count_act(bank, what);
  endfunction

  function void do_cas(cmb_slot_t slot, longint tck);
    int unsigned bank;
    int unsigned group;
    int unsigned key;
    int other;
    bit is_read;
    string what;
    bank = 32'({slot.bg, slot.ba});
    group = 32'(slot.bg);
    is_read = (slot.cmd == CMD_RD);
    what = is_read ? "RD" : "WR";
    if (slot.ap) what = {what, "A"};
    what = $sformatf("%s %s col %0d", what, bank_name(bank), slot.addr[10:4]);

    if (slot.addr[3:0] != 0 || slot.addr[SlotAddrW-1:11] != 0)
      violate("CAS_ADDR", $sformatf("%s at tCK %0d has address 0x%0h", what, tck, slot.addr));
    if (!bank_open[bank])
      violate("CAS_CLOSED", $sformatf("%s at tCK %0d to a closed bank", what, tck));
    if (is_read ? (last_rd_cycle == cycle) : (last_wr_cycle == cycle))
      violate(is_read ? "RD_BUS" : "WR_BUS", $sformatf("%s at tCK %0d is the second in its cycle",
                                                       what, tck));

    need("tRCD", {"ACT ", bank_name(bank)}, bank_act[bank], what, tck, t_rcd);
    if (is_read) begin
      need("tCCD_L", $sformatf("RD bg%0d", slot.bg), group_rd[slot.bg], what, tck, t_ccd_l);
      other = latest_other_group(group_rd, group);
      need("tCCD_S", $sformatf("RD bg%0d", other), group_rd[other], what, tck, t_ccd_s);
      need("tWTR_L", $sformatf("WR bg%0d", slot.bg), group_wr[slot.bg], what, tck,
           t_cwl + tck_t'(BurstTck) + t_wtr_l);
      other = latest_other_group(group_wr, group);
      need("tWTR_S", $sformatf("WR bg%0d", other), group_wr[other], what, tck,
           t_cwl + tck_t'(BurstTck) + t_wtr_s);
      bank_rd[bank] = tck;
      group_rd[slot.bg] = tck;
      last_rd = tck;
      last_rd_cycle = cycle;
    end else begin
      need("tCCD_L", $sformatf("WR bg%0d", slot.bg), group_wr[slot.bg], what, tck, t_ccd_l);
      other = latest_other_group(group_wr, group);
      need("tCCD_S", $sformatf("WR bg%0d", other), group_wr[other], what, tck, t_ccd_s);
      need("tRTW", "RD", last_rd, what, tck, t_rtw);
      bank_wr[bank] = tck;
      group_wr[slot.bg] = tck;
      last_wr_cycle = cycle;
    end

    // Auto-precharge takes effect at the first legal PRE time, which may lie in the future
    if (slot.ap && bank_open[bank]) begin
      longint close_tck;
      close_tck = is_read ? tck + t_rtp : tck + t_cwl + tck_t'(BurstTck) + t_wr;
      if (bank_act[bank] + t_ras > close_tck) close_tck = bank_act[bank] + t_ras;
      bank_open[bank] = 1'b0;
      bank_pre[bank] = close_tck;
      bank_pre_cmd[bank] = {is_read ? "RDA" : "WRA", " auto-precharge ", bank_name(bank)};
    end

    key = line_key(group, bank % 4, 32'(bank_row[bank]), 32'(slot.addr[10:4]));
    if (is_read) begin
      read_rec_t rec;
      rec.due = cycle + tck_t'(rd_lat) - 1;
      rec.key = key;
      rec.source = -1;
      rec.word = '0;
      if (write_pending_id.exists(key)) begin
        rec.source = int'(write_pending_id[key]);
        if (write_refs.exists(rec.source)) write_refs[rec.source]++;
        else write_refs[rec.source] = 1;
      end else if (mem.exists(key)) begin
        rec.word = mem[key];
      end
      read_q.push_back(rec);
    end else begin
      write_rec_t rec;
      rec.due = cycle + tck_t'(wr_dly);
      rec.key = key;
      rec.id = next_write_id++;
      rec.reset_seen = (dram_reset_n !== 1'b1) || (ctrl_reset_n !== 1'b1);
      rec.scrub = scrub_expect.exists(key);
      if (rec.scrub) begin
        scrub_expect[key]--;
        if (scrub_expect[key] == 0) scrub_expect.delete(key);
      end
      write_q.push_back(rec);
      write_pending_id[key] = rec.id;
    end
  endfunction

  function void do_command(cmb_slot_t slot, int unsigned slot_index);
    longint tck;
    cmb_cmd_e code;
    string what;
    bit mask[NumBanks];
    tck = cycle * tck_t'(SlotsPerCycle) + tck_t'(slot_index);
    code = slot.cmd;
    what = cmd_name(code);
    cmd_counts[code]++;
    if (trace_commands)
      $display("CMD sc%0d cycle %0d slot %0d %s bg%0d ba%0d addr 0x%0h ap %0d", ScIndex, cycle,
               slot_index, what, slot.bg, slot.ba, slot.addr, slot.ap);

    // Commands in reset or asleep are flagged and then carried out, to avoid a cascade of
    // follow-on faults. A DRAM reset keeps contents, bank state and timing history.
    if (dram_reset_n !== 1'b1)
      violate("DRAM_RESET", $sformatf("%s at tCK %0d while dram_reset_n is low", what, tck));
    if (slot.rank != 1'b0) violate("RANK", $sformatf("%s at tCK %0d to rank 1", what, tck));

    // An exit to a device not in that state is a NOP and has no timing
    if (code == CMD_SRX && power != SelfRefresh) return;
    if (code == CMD_PDX && power != PowerDown) return;
    if (power != Awake && code != CMD_SRX && code != CMD_PDX)
      violate("ASLEEP", $sformatf("%s at tCK %0d while in %s", what, tck,
                                  power == SelfRefresh ? "self-refresh" : "power-down"));

    need("tXS", "SRX", last_srx, what, tck, t_xs);
    need("tXP", "PDX", last_pdx, what, tck, t_xp);

    case (code)
      CMD_ACT: do_act(slot, tck);
      CMD_RD, CMD_WR: do_cas(slot, tck);
      CMD_PRE: begin
        bank_busy(32'({slot.bg, slot.ba}), tck, $sformatf("PRE %s", bank_name(32'({slot.bg, slot.ba}))),
                  1'b1);
        if (bank_open[{slot.bg, slot.ba}]) close_bank(32'({slot.bg, slot.ba}), tck, "PRE");
      end
      CMD_PREA: begin
        for (int b = 0; b < NumBanks; b++) mask[b] = 1'b1;
        refresh_busy(mask, tck, what, 1'b1);
        for (int b = 0; b < NumBanks; b++) if (bank_open[b]) close_bank(b, tck, "PREA");
      end
      CMD_PRESB: begin
        for (int b = 0; b < NumBanks; b++) mask[b] = (b % 4 == int'(slot.ba));
        refresh_busy(mask, tck, what, 1'b1);
        for (int g = 0; g < NumBg; g++)
          if (bank_open[g*4+int'(slot.ba)]) close_bank(g * 4 + int'(slot.ba), tck, "PRESB");
      end
      CMD_REFAB, CMD_RFMAB, CMD_REFSB, CMD_RFMSB: begin
        bit same_bank;
        same_bank = (code == CMD_REFSB || code == CMD_RFMSB);
        if (same_bank) what = $sformatf("%s ba%0d", what, slot.ba);
        for (int b = 0; b < NumBanks; b++) mask[b] = !same_bank || (b % 4 == int'(slot.ba));
        refresh_banks_ready(mask, tck, what);
        refresh_busy(mask, tck, what);
        if (same_bank) begin
          refsb_to_other_index(32'(slot.ba), tck, what);
          last_refsb[slot.ba] = tck;
          last_refsb_cmd[slot.ba] = what;
        end
        start_refresh(mask, tck, code, what);
        case (code)
          CMD_REFAB: begin
            refabs++;
            refab_round();
            uncount(mask, rh_ref_dec);
          end
          CMD_REFSB: begin
            refsb_round(32'(slot.ba), tck);
            uncount(mask, rh_ref_dec);
          end
          default: uncount(mask, rh_rfm_dec);
        endcase
      end
      CMD_SRE: begin
        enter_self_refresh(tck);
        power = SelfRefresh;
        last_sre = tck;
      end
      CMD_PDE: begin
        power = PowerDown;
        last_pde = tck;
      end
      CMD_SRX: begin
        need("tCSSR", "SRE", last_sre, what, tck, t_cssr);
        power = Awake;
        last_srx = tck;
        srx_hold_end = cycle + ((t_xs + tck_t'(SlotsPerCycle) - 1) / tck_t'(SlotsPerCycle) > 1 ?
                                (t_xs + tck_t'(SlotsPerCycle) - 1) / tck_t'(SlotsPerCycle) : 1);
      end
      CMD_PDX: begin
        need("tPD", "PDE", last_pde, what, tck, t_pd);
        power = Awake;
        last_pdx = tck;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------

  function void store_line(write_rec_t rec, word_t word, bit undefined);
    mem[rec.key] = word;
    line_undef[rec.key] = undefined;
    line_gen[rec.key] = line_gen.exists(rec.key) ? line_gen[rec.key] + 1 : 1;
    if (write_pending_id.exists(rec.key) && write_pending_id[rec.key] == rec.id)
      write_pending_id.delete(rec.key);
    if (write_refs.exists(rec.id)) write_words[rec.id] = word;
  endfunction

  function void take_write_data();
    bit taken;
    taken = 1'b0;
    if (dram_reset_n !== 1'b1 || ctrl_reset_n !== 1'b1)
      foreach (write_q[w]) write_q[w].reset_seen = 1'b1;

    // A word that is missing after either reset was lost to it, which the controller may do.
    // The line becomes undefined (all ones, uncorrectable) without a violation.
    while (write_q.size() > 0 && write_q[0].due <= cycle) begin
      write_rec_t rec;
      rec = write_q.pop_front();
      if (rec.due == cycle && !taken && phy_wrdata_valid === 1'b1) begin
        if (rec.scrub) check_scrub_word(rec.key, phy_wrdata);
        store_line(rec, phy_wrdata, 1'b0);
        taken = 1'b1;
      end else begin
        if (!rec.reset_seen && rec.due == cycle)
          violate("WDATA_MISSING", $sformatf("no write word in cycle %0d for the WR of cycle %0d",
                                             cycle, cycle - tck_t'(wr_dly)));
        store_line(rec, '1, 1'b1);
      end
    end
    if (phy_wrdata_valid === 1'b1 && !taken)
      violate("WDATA_UNEXPECTED", $sformatf("write word in cycle %0d with no WR %0d cycles before",
                                            cycle, wr_dly));
  endfunction

  function automatic word_t apply_device_faults(word_t word);
    for (int d = 0; d < NumDevices; d++) begin
      if (!device_stuck[d]) continue;
      for (int b = 0; b < DramBeats; b++) begin
        if (Edge) word[DramBeatW*b+8*d+:8] = device_value[d];
        else word[DramBeatW*b+4*d+:4] = device_value[d][3:0];
      end
    end
    return word;
  endfunction

  function bit return_read(output word_t word);
    read_rec_t rec;
    word = '0;
    if (read_q.size() == 0 || read_q[0].due > cycle) return 1'b0;
    rec = read_q.pop_front();
    word = rec.word;
    if (rec.source >= 0) begin
      int unsigned id;
      id = rec.source;
      if (write_words.exists(id)) begin
        word = write_words[id];
      end else begin
        violate("WDATA_LATE_RD", $sformatf(
                "read returned in cycle %0d before the word of an earlier WR to its line", cycle));
        word = '1;
      end
      write_refs[id]--;
      if (write_refs[id] == 0) begin
        write_refs.delete(id);
        write_words.delete(id);
      end
    end
    word = apply_device_faults(word);
    last_read_word[rec.key] = word;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Per cycle: data in, slots, refresh debt, data out
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    bit read_valid;
    word_t read_word;
    take_write_data();

    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      int unsigned span;
      slot = phy_slot[k];
      if (slot.valid === 1'b0) continue;
      if (slot.valid !== 1'b1) begin
        if (dram_reset_n === 1'b1)
          violate("SLOT_X", $sformatf("slot %0d of cycle %0d has an unknown valid", k, cycle));
        continue;
      end
      if (slot.cmd == CMD_NOP || 32'(slot.cmd) >= NumCmdCodes) begin
        violate("CMD_CODE", $sformatf("slot %0d of cycle %0d carries code %0d", k, cycle,
                                      slot.cmd));
        continue;
      end
      span = occ[slot.cmd] == 0 ? 1 : occ[slot.cmd];
      if (k + span > SlotsPerCycle)
        violate("OCC_SPAN", $sformatf("%s in slot %0d of cycle %0d occupies %0d slots",
                                      cmd_name(slot.cmd), k, cycle, span));
      for (int m = k + 1; m < k + span && m < SlotsPerCycle; m++)
        if (phy_slot[m].valid === 1'b1)
          violate("OCC_OVERLAP", $sformatf("%s in slot %0d of cycle %0d lies inside %s of slot %0d",
                                           cmd_name(phy_slot[m].cmd), m, cycle, cmd_name(slot.cmd),
                                           k));
      do_command(slot, k);
    end

    // Debt grows one per interval, and is frozen from the SRE cycle up to and including cycle
    // q + max(1, ceil(tXS / 8)) for an SRX in cycle q, when the hold is released. Power-down
    // does not freeze it.
    if (ref_check && power != SelfRefresh && ref_interval != 0
        && (srx_hold_end == Never || cycle > srx_hold_end)) begin
      ref_count_cycles++;
      if (ref_count_cycles >= tck_t'(ref_interval)) begin
        ref_count_cycles = 0;
        ref_debt++;
        if (ref_debt > 0 && ref_debt > int'(ref_debt_max)) ref_debt_max = ref_debt;
        if (ref_debt > int'(ref_postpone))
          violate("REF_DEBT", $sformatf("%0d refreshes owed in cycle %0d, limit %0d", ref_debt,
                                        cycle, ref_postpone));
      end
    end

    read_valid = return_read(read_word);
    phy_rddata_valid <= read_valid;
    if (read_valid) phy_rddata <= read_word;
    cycle++;
  end

endmodule
