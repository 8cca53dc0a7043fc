// Access to the DIMM model of subchannel s, included into the testbench top

// Hierarchical calls need a constant instance, so each access picks its model by case
`define CMB_DIMM_DO(sc, call) \
  case (sc) \
    0: u_dimm0.call; \
    1: u_dimm1.call; \
    2: u_dimm2.call; \
    default: u_dimm3.call; \
  endcase

`define CMB_DIMM_RETURN(sc, call) \
  case (sc) \
    0: return u_dimm0.call; \
    1: return u_dimm1.call; \
    2: return u_dimm2.call; \
    default: return u_dimm3.call; \
  endcase

// Settings
function void dimm_param_sc(int unsigned s, string name, int unsigned value);
  `CMB_DIMM_DO(s, set_param(name, value))
endfunction

function void dimm_param(string name, int unsigned value);
  for (int unsigned s = 0; s < NumSc; s++) dimm_param_sc(s, name, value);
endfunction

// The PHY delays of each channel, the rest alike on every subchannel
function void dimm_setup();
  for (int i = 0; i < NumTimingRegs; i++) dimm_param(cmb_tb_cfg::tim_name[i], cfg.tim[i]);
  for (int c = 0; c < NumCmdCodes; c++) dimm_param($sformatf("OCC_%0d", c), cfg.occ[c]);
  dimm_phy_delays();
  dimm_param("REFI", cfg.ref_interval);
  dimm_param("POSTPONE", cfg.ref_postpone);
  dimm_param("CHECK", 1);
endfunction

function void dimm_phy_delays();
  for (int unsigned s = 0; s < NumSc; s++) begin
    dimm_param_sc(s, "RD_LAT", cfg.rd_lat_of(s / 2));
    dimm_param_sc(s, "WR_DLY", cfg.wr_dly_of(s / 2));
  end
endfunction

// Violations, summed over the build's subchannels
function int unsigned dimm_violations_sc(int unsigned s);
  `CMB_DIMM_RETURN(s, violations())
endfunction

function int unsigned dimm_violations();
  int unsigned n;
  n = 0;
  for (int unsigned s = 0; s < NumSc; s++) n += dimm_violations_sc(s);
  return n;
endfunction

function int unsigned dimm_violations_of_sc(int unsigned s, string rule);
  `CMB_DIMM_RETURN(s, violations_of(rule))
endfunction

function int unsigned dimm_violations_of(string rule);
  int unsigned n;
  n = 0;
  for (int unsigned s = 0; s < NumSc; s++) n += dimm_violations_of_sc(s, rule);
  return n;
endfunction

// Counts and state
function int unsigned dimm_command_count(int unsigned s, int unsigned code);
  `CMB_DIMM_RETURN(s, command_count(code))
endfunction

function int unsigned dimm_command_total(int unsigned code);
  int unsigned n;
  n = 0;
  for (int unsigned s = 0; s < NumSc; s++) n += dimm_command_count(s, code);
  return n;
endfunction

function int dimm_refresh_debt(int unsigned s);
  `CMB_DIMM_RETURN(s, refresh_debt())
endfunction

function int unsigned dimm_max_debt_seen(int unsigned s);
  `CMB_DIMM_RETURN(s, max_debt_seen())
endfunction

function int unsigned dimm_refresh_count(int unsigned s);
  `CMB_DIMM_RETURN(s, refresh_count())
endfunction

function longint dimm_cycles_to_interval_end(int unsigned s);
  `CMB_DIMM_RETURN(s, cycles_to_interval_end())
endfunction

function int unsigned dimm_refsb_round_count(int unsigned s);
  `CMB_DIMM_RETURN(s, refsb_round_count())
endfunction

function int unsigned dimm_act_count(int unsigned s, int unsigned bank);
  `CMB_DIMM_RETURN(s, act_count(bank))
endfunction

function int unsigned dimm_max_act_count(int unsigned s, int unsigned bank);
  `CMB_DIMM_RETURN(s, max_act_count(bank))
endfunction

function int unsigned dimm_total_acts(int unsigned s, int unsigned bank);
  `CMB_DIMM_RETURN(s, total_acts(bank))
endfunction

function bit dimm_any_bank_open(int unsigned s);
  `CMB_DIMM_RETURN(s, any_bank_open())
endfunction

function bit dimm_asleep(int unsigned s);
  `CMB_DIMM_RETURN(s, asleep())
endfunction

// Stored lines and faults
function bit dimm_line_written(int unsigned s, int unsigned bg, int unsigned ba, int unsigned row,
                               int unsigned col);
  `CMB_DIMM_RETURN(s, line_written(bg, ba, row, col))
endfunction

function logic [639:0] dimm_peek(int unsigned s, int unsigned bg, int unsigned ba,
                                 int unsigned row, int unsigned col);
  logic [639:0] word;
  `CMB_DIMM_DO(s, peek_line(bg, ba, row, col, word))
  return word;
endfunction

function void dimm_inject_symbol(int unsigned s, int unsigned bg, int unsigned ba,
                                 int unsigned row, int unsigned col, int unsigned codeword,
                                 int unsigned position, byte unsigned value);
  `CMB_DIMM_DO(s, inject_symbol(bg, ba, row, col, codeword, position, value))
endfunction

function void dimm_inject_device(int unsigned s, int unsigned device, byte unsigned value,
                                 bit enable);
  `CMB_DIMM_DO(s, inject_device(device, value, enable))
endfunction

function void dimm_clear_faults();
  for (int unsigned s = 0; s < NumSc; s++) begin
    `CMB_DIMM_DO(s, clear_faults())
  end
endfunction

function void dimm_expect_scrub_write(int unsigned s, int unsigned bg, int unsigned ba,
                                      int unsigned row, int unsigned col);
  `CMB_DIMM_DO(s, expect_scrub_write(bg, ba, row, col))
endfunction

// One count per subchannel, as "sc0/sc1/...": the violations for code -1, else the commands
function string dimm_per_sc(int code);
  string text;
  text = "";
  for (int unsigned s = 0; s < NumSc; s++)
  text = {text, s == 0 ? "" : "/", $sformatf("%0d", code < 0 ? dimm_violations_sc(s) :
                                                         dimm_command_count(s, code))};
  return text;
endfunction

`undef CMB_DIMM_DO
`undef CMB_DIMM_RETURN
