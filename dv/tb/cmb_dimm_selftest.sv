// Self-test of the DIMM model: hand-timed legal and illegal command sequences
module cmb_dimm_selftest;
  import cmb_pkg::*;

  typedef logic [PhyDataW-1:0] word_t;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic dram_reset_n = 1'b1;
  logic ctrl_reset_n = 1'b1;
  cmb_slot_vec_t phy_slot = '0;
  word_t phy_wrdata = '0;
  logic phy_wrdata_valid = 1'b0;
  word_t server_rddata;
  logic server_rddata_valid;
  word_t edge_rddata;
  logic edge_rddata_valid;

  // Both builds see the same commands, so they must flag the same faults
  cmb_dimm_model #(
      .Edge   (1'b0),
      .ScIndex(0)
  ) server_dimm (
      .clk             (clk),
      .dram_reset_n    (dram_reset_n),
      .ctrl_reset_n    (ctrl_reset_n),
      .phy_slot        (phy_slot),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_valid(phy_wrdata_valid),
      .phy_rddata      (server_rddata),
      .phy_rddata_valid(server_rddata_valid)
  );

  cmb_dimm_model #(
      .Edge   (1'b1),
      .ScIndex(1)
  ) edge_dimm (
      .clk             (clk),
      .dram_reset_n    (dram_reset_n),
      .ctrl_reset_n    (ctrl_reset_n),
      .phy_slot        (phy_slot),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_valid(phy_wrdata_valid),
      .phy_rddata      (edge_rddata),
      .phy_rddata_valid(edge_rddata_valid)
  );

  // Plans keyed by controller cycle
  cmb_slot_vec_t slot_plan[longint];
  word_t write_plan[longint];
  bit reset_plan[longint];
  bit ctrl_reset_plan[longint];
  word_t server_expect[longint];
  word_t edge_expect[longint];

  longint cycle = 0;
  longint base = 0;
  longint last_planned = 0;
  longint rd_lat = 5;
  longint wr_dly = 4;
  int unsigned data_errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  // Drive the plan and check read words of the cycle that just ended
  always @(posedge clk) begin
    longint ended;
    ended = cycle - 1;
    if (cycle > 0) begin
      if (server_expect.exists(ended)) begin
        if (server_rddata_valid !== 1'b1 || server_rddata !== server_expect[ended]) begin
          data_errors++;
          $display("  server read word of cycle %0d wrong (valid %b)", ended, server_rddata_valid);
        end
        server_expect.delete(ended);
      end else if (server_rddata_valid !== 1'b0) begin
        data_errors++;
        $display("  server read word in cycle %0d with no read due", ended);
      end
      if (edge_expect.exists(ended)) begin
        if (edge_rddata_valid !== 1'b1 || edge_rddata !== edge_expect[ended]) begin
          data_errors++;
          $display("  edge read word of cycle %0d wrong (valid %b)", ended, edge_rddata_valid);
        end
        edge_expect.delete(ended);
      end else if (edge_rddata_valid !== 1'b0) begin
        data_errors++;
        $display("  edge read word in cycle %0d with no read due", ended);
      end
    end
    phy_slot <= slot_plan.exists(cycle) ? slot_plan[cycle] : '0;
    phy_wrdata_valid <= write_plan.exists(cycle);
    phy_wrdata <= write_plan.exists(cycle) ? write_plan[cycle] : '0;
    dram_reset_n <= !reset_plan.exists(cycle);
    ctrl_reset_n <= !ctrl_reset_plan.exists(cycle);
    cycle = cycle + 1;
  end

  initial begin
    #2_000_000;
    $fatal(1, "dimm self-test watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // Planning helpers, times in tCK from the start of the case
  // ---------------------------------------------------------------------------

  function automatic void put(longint tck, cmb_cmd_e cmd, int bg, int ba, int addr, bit ap = 1'b0,
                              bit rank = 1'b0, bit valid = 1'b1);
    longint at;
    int k;
    cmb_slot_vec_t slots;
    at = base + tck / 8;
    k = int'(tck % 8);
    slots = slot_plan.exists(at) ? slot_plan[at] : '0;
    slots[k].valid = valid;
    slots[k].cmd = cmd;
    slots[k].rank = rank;
    slots[k].bg = 3'(bg);
    slots[k].ba = 2'(ba);
    slots[k].addr = 17'(addr);
    slots[k].ap = ap;
    slot_plan[at] = slots;
    if (tck / 8 > last_planned) last_planned = tck / 8;
  endfunction

  function automatic void act(longint tck, int bg, int ba, int row);
    put(tck, CMD_ACT, bg, ba, row);
  endfunction

  function automatic void pre(longint tck, int bg, int ba);
    put(tck, CMD_PRE, bg, ba, 0);
  endfunction

  function automatic void cmd(longint tck, cmb_cmd_e code);
    put(tck, code, 0, 0, 0);
  endfunction

  function automatic void refsb(longint tck, int ba);
    put(tck, CMD_REFSB, 0, ba, 0);
  endfunction

  function automatic void rd(longint tck, int bg, int ba, int col, bit ap = 1'b0,
                             word_t server_word = '0, word_t edge_word = '0);
    put(tck, CMD_RD, bg, ba, col << 4, ap);
    server_expect[base+tck/8+rd_lat] = server_word;
    edge_expect[base+tck/8+rd_lat] = edge_word;
  endfunction

  function automatic void wr(longint tck, int bg, int ba, int col, word_t word, bit ap = 1'b0,
                             bit send = 1'b1);
    put(tck, CMD_WR, bg, ba, col << 4, ap);
    if (send) write_plan[base+tck/8+wr_dly] = word;
  endfunction

  function automatic word_t pattern(int unsigned seed);
    word_t word;
    for (int i = 0; i < PhyDataW / 32; i++) word[32*i+:32] = seed * 32'h9E37_79B9 ^ i * 32'h85EB_CA6B;
    return word;
  endfunction

  function automatic void set_both(string name, int unsigned value);
    server_dimm.set_param(name, value);
    edge_dimm.set_param(name, value);
  endfunction

  // A check outside a case counts on its own
  function automatic void expect_true(bit condition, string what);
    if (condition) passed++;
    else failed++;
    $display("%s: %s", condition ? "PASS" : "FAIL", what);
  endfunction

  task automatic wait_until(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Case framing
  // ---------------------------------------------------------------------------

  int unsigned errors_at_start;
  string case_name;

  int unsigned errors_checked = 0;

  // Read words that go wrong between cases count as a failure of their own
  task automatic between_cases();
    if (data_errors != errors_checked) begin
      failed++;
      $display("FAIL: read words between cases");
      errors_checked = data_errors;
    end
  endtask

  task automatic begin_case(string name);
    @(negedge clk);
    between_cases();
    case_name = name;
    base = cycle + 2;
    last_planned = 0;
    errors_at_start = data_errors;
    server_dimm.clear_violations();
    edge_dimm.clear_violations();
  endtask

  // rules lists the expected rule of every planted fault, separated by spaces
  task automatic end_case(int unsigned expected, string rules, longint hold = 0);
    longint cleanup;
    longint finish;
    int unsigned want[string];
    string token;
    bit ok;

    cleanup = last_planned + 16;
    put(cleanup * 8, CMD_PREA, 0, 0, 0);
    finish = cleanup + rd_lat + 12;
    if (hold > finish) finish = hold;
    wait_until(base + finish);

    token = "";
    for (int i = 0; i <= rules.len(); i++) begin
      if (i == rules.len() || rules[i] == " ") begin
        if (token.len() > 0) want[token] = want.exists(token) ? want[token] + 1 : 1;
        token = "";
      end else begin
        token = {token, string'(rules[i])};
      end
    end

    ok = (data_errors == errors_at_start);
    if (server_dimm.violations() != expected || edge_dimm.violations() != expected) begin
      ok = 1'b0;
      $display("  expected %0d violations, server saw %0d and edge %0d", expected,
               server_dimm.violations(), edge_dimm.violations());
    end
    foreach (want[rule]) begin
      if (server_dimm.violations_of(rule) != want[rule] || edge_dimm.violations_of(rule) != want[rule]) begin
        ok = 1'b0;
        $display("  expected %0d of %s, server saw %0d and edge %0d", want[rule], rule,
                 server_dimm.violations_of(rule), edge_dimm.violations_of(rule));
      end
    end
    if (ok) passed++;
    else failed++;
    $display("%s: %s", ok ? "PASS" : "FAIL", case_name);
    errors_checked = data_errors;
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  word_t word_a, word_b, word_c, word_d, server_word, edge_word, peeked;
  int unsigned acts_before;

  initial begin
    set_both("tRCD", 20);
    set_both("tRP", 18);
    set_both("tRAS", 40);
    set_both("tRC", 62);
    set_both("tRRD_S", 9);
    set_both("tRRD_L", 13);
    set_both("tCCD_S", 8);
    set_both("tCCD_L", 12);
    set_both("tWTR_S", 5);
    set_both("tWTR_L", 11);
    set_both("tFAW", 44);
    set_both("tRTP", 10);
    set_both("tWR", 21);
    set_both("tRFC_AB", 100);
    set_both("tRFC_SB", 60);
    set_both("tRTW", 15);
    set_both("tCWL", 16);
    set_both("tXS", 110);
    set_both("tXP", 12);
    set_both("tREFSBRD", 0);
    set_both("RD_LAT", 32'(rd_lat));
    set_both("WR_DLY", 32'(wr_dly));
    set_both("OCC_1", 2);
    set_both("OCC_2", 2);
    set_both("OCC_3", 2);
    set_both("OCC_11", 2);
    repeat (4) @(negedge clk);

    // Activate, read, precharge
    begin_case("read miss at exact tRCD and tRAS");
    act(0, 0, 0, 1);
    rd(20, 0, 0, 3);
    pre(40, 0, 0);
    end_case(0, "");

    begin_case("RD one tCK inside tRCD");
    act(0, 0, 1, 2);
    rd(19, 0, 1, 3);
    end_case(1, "tRCD");

    begin_case("PRE one tCK inside tRAS");
    act(0, 0, 2, 3);
    pre(39, 0, 2);
    end_case(1, "tRAS");

    begin_case("ACT one tCK inside tRP");
    act(0, 0, 3, 4);
    pre(48, 0, 3);
    act(65, 0, 3, 4);
    end_case(1, "tRP");

    begin_case("ACT one tCK inside tRC");
    act(0, 1, 0, 5);
    pre(40, 1, 0);
    act(61, 1, 0, 5);
    end_case(1, "tRC");

    begin_case("ACT at exact tRC");
    act(0, 1, 1, 6);
    pre(44, 1, 1);
    act(62, 1, 1, 6);
    end_case(0, "");

    // Activate spacing
    begin_case("ACT one tCK inside tRRD_L");
    act(0, 2, 0, 7);
    act(12, 2, 1, 7);
    end_case(1, "tRRD_L");

    begin_case("ACT at exact tRRD_L");
    act(0, 2, 2, 8);
    act(13, 2, 3, 8);
    end_case(0, "");

    begin_case("ACT one tCK inside tRRD_S");
    act(0, 3, 0, 9);
    act(8, 4, 0, 9);
    end_case(1, "tRRD_S");

    begin_case("ACT at exact tRRD_S");
    act(0, 3, 1, 10);
    act(9, 4, 1, 10);
    end_case(0, "");

    begin_case("fifth ACT one tCK inside tFAW");
    for (int g = 0; g < 4; g++) act(9 * g, g, 0, 11);
    act(43, 4, 0, 11);
    end_case(1, "tFAW");

    begin_case("fifth ACT at exact tFAW");
    for (int g = 0; g < 4; g++) act(9 * g, g, 1, 12);
    act(44, 4, 1, 12);
    end_case(0, "");

    // Column spacing
    begin_case("RD to RD one tCK inside tCCD_L");
    act(0, 0, 0, 13);
    act(13, 0, 1, 13);
    rd(33, 0, 0, 1);
    rd(44, 0, 1, 1);
    end_case(1, "tCCD_L");

    begin_case("RD to RD at exact tCCD_L");
    act(0, 0, 0, 14);
    act(13, 0, 1, 14);
    rd(33, 0, 0, 1);
    rd(45, 0, 1, 1);
    end_case(0, "");

    begin_case("RD to RD one tCK inside tCCD_S");
    act(0, 0, 2, 15);
    act(9, 1, 2, 15);
    rd(29, 0, 2, 1);
    rd(36, 1, 2, 1);
    end_case(1, "tCCD_S");

    begin_case("RD to RD at exact tCCD_S");
    act(0, 0, 2, 16);
    act(9, 1, 2, 16);
    rd(29, 0, 2, 1);
    rd(37, 1, 2, 1);
    end_case(0, "");

    begin_case("WR to WR one tCK inside tCCD_L");
    act(0, 2, 0, 17);
    act(13, 2, 1, 17);
    wr(33, 2, 0, 1, pattern(17));
    wr(44, 2, 1, 1, pattern(18));
    end_case(1, "tCCD_L");

    begin_case("WR to WR one tCK inside tCCD_S");
    act(0, 2, 2, 18);
    act(9, 3, 2, 18);
    wr(29, 2, 2, 1, pattern(19));
    wr(36, 3, 2, 1, pattern(20));
    end_case(1, "tCCD_S");

    // Write to read is CWL + 8 + tWTR: 35 tCK in one group, 29 across groups
    begin_case("WR to RD one tCK inside tWTR_L");
    act(0, 4, 0, 19);
    act(13, 4, 1, 19);
    wr(24, 4, 0, 1, pattern(21));
    rd(58, 4, 1, 1);
    end_case(1, "tWTR_L");

    begin_case("WR to RD at exact tWTR_L");
    act(0, 4, 0, 20);
    act(13, 4, 1, 20);
    wr(24, 4, 0, 1, pattern(22));
    rd(59, 4, 1, 1);
    end_case(0, "");

    begin_case("WR to RD one tCK inside tWTR_S");
    act(0, 5, 0, 21);
    act(9, 6, 0, 21);
    wr(24, 5, 0, 1, pattern(23));
    rd(52, 6, 0, 1);
    end_case(1, "tWTR_S");

    begin_case("WR to RD at exact tWTR_S");
    act(0, 5, 0, 22);
    act(9, 6, 0, 22);
    wr(24, 5, 0, 1, pattern(24));
    rd(53, 6, 0, 1);
    end_case(0, "");

    begin_case("RD to WR one tCK inside tRTW");
    act(0, 0, 0, 23);
    act(9, 1, 0, 23);
    rd(20, 0, 0, 1);
    wr(34, 1, 0, 1, pattern(25));
    end_case(1, "tRTW");

    begin_case("RD to WR at exact tRTW");
    act(0, 0, 0, 24);
    act(9, 1, 0, 24);
    rd(20, 0, 0, 1);
    wr(35, 1, 0, 1, pattern(26));
    end_case(0, "");

    // Precharge after a column command; write recovery is CWL + 8 + tWR = 45 tCK
    begin_case("PRE one tCK inside tRTP");
    act(0, 0, 1, 25);
    rd(32, 0, 1, 1);
    pre(41, 0, 1);
    end_case(1, "tRTP");

    begin_case("PRE one tCK inside tWR");
    act(0, 0, 2, 26);
    wr(20, 0, 2, 1, pattern(27));
    pre(64, 0, 2);
    end_case(1, "tWR");

    begin_case("PRE at exact tWR");
    act(0, 0, 2, 27);
    wr(20, 0, 2, 1, pattern(28));
    pre(65, 0, 2);
    end_case(0, "");

    // Auto-precharge closes at max(CAS + tRTP or CWL + 8 + tWR, ACT + tRAS)
    begin_case("ACT one tCK inside tRP after RDA");
    act(0, 1, 1, 28);
    rd(40, 1, 1, 1, 1'b1);
    act(67, 1, 1, 28);
    end_case(1, "tRP");

    begin_case("ACT at exact tRP after RDA");
    act(0, 1, 1, 29);
    rd(40, 1, 1, 1, 1'b1);
    act(68, 1, 1, 29);
    end_case(0, "");

    begin_case("ACT one tCK inside tRP after WRA");
    act(0, 1, 2, 30);
    wr(20, 1, 2, 1, pattern(29), 1'b1);
    act(82, 1, 2, 30);
    end_case(1, "tRP");

    begin_case("ACT at exact tRP after WRA");
    act(0, 1, 2, 31);
    wr(20, 1, 2, 1, pattern(30), 1'b1);
    act(83, 1, 2, 31);
    end_case(0, "");

    // Bank state
    begin_case("RD after auto-precharge");
    act(0, 1, 3, 32);
    rd(20, 1, 3, 1, 1'b1);
    rd(32, 1, 3, 2);
    end_case(1, "CAS_CLOSED");

    begin_case("ACT to an open bank");
    act(0, 2, 0, 33);
    act(62, 2, 0, 33);
    end_case(1, "ACT_OPEN");

    begin_case("RD to a closed bank");
    rd(0, 2, 1, 99);
    end_case(1, "CAS_CLOSED");

    // Refresh
    begin_case("REFAB with a bank open");
    act(0, 3, 0, 35);
    cmd(50, CMD_REFAB);
    end_case(1, "REF_OPEN");

    begin_case("REFAB one tCK inside tRP");
    act(0, 3, 1, 36);
    pre(40, 3, 1);
    cmd(57, CMD_REFAB);
    end_case(1, "tRP");

    begin_case("REFAB at exact tRP");
    act(0, 3, 1, 37);
    pre(40, 3, 1);
    cmd(58, CMD_REFAB);
    end_case(0, "");

    begin_case("REFAB one tCK inside tRP after RDA");
    act(0, 3, 2, 38);
    rd(40, 3, 2, 1, 1'b1);
    cmd(67, CMD_REFAB);
    end_case(1, "tRP");

    begin_case("ACT one tCK inside tRFC_AB");
    cmd(0, CMD_REFAB);
    act(99, 4, 2, 39);
    end_case(1, "tRFC_AB");

    begin_case("REFAB one tCK inside tRFC_AB");
    cmd(0, CMD_REFAB);
    cmd(99, CMD_REFAB);
    end_case(1, "tRFC_AB");

    begin_case("REFAB and ACT at exact tRFC_AB");
    cmd(0, CMD_REFAB);
    cmd(100, CMD_REFAB);
    act(200, 4, 3, 41);
    end_case(0, "");

    // Power states
    begin_case("ACT in self-refresh");
    cmd(0, CMD_SRE);
    act(16, 5, 1, 42);
    cmd(40, CMD_SRX);
    end_case(1, "ASLEEP");

    begin_case("MRW one tCK inside tXS");
    cmd(0, CMD_SRE);
    cmd(80, CMD_SRX);
    cmd(189, CMD_MRW);
    end_case(1, "tXS");

    begin_case("MRW at exact tXS");
    cmd(0, CMD_SRE);
    cmd(80, CMD_SRX);
    cmd(190, CMD_MRW);
    end_case(0, "");

    begin_case("ACT one tCK inside tXP");
    cmd(0, CMD_PDE);
    cmd(40, CMD_PDX);
    act(51, 5, 2, 45);
    end_case(1, "tXP");

    begin_case("ACT at exact tXP");
    cmd(0, CMD_PDE);
    cmd(40, CMD_PDX);
    act(52, 5, 2, 46);
    end_case(0, "");

    begin_case("SRX and PDX to an awake device");
    cmd(0, CMD_SRX);
    cmd(1, CMD_PDX);
    act(2, 5, 3, 47);
    end_case(0, "");

    begin_case("recovery exits from self-refresh");
    cmd(0, CMD_SRE);
    cmd(40, CMD_SRX);
    cmd(41, CMD_PDX);
    act(150, 6, 1, 48);
    end_case(0, "");

    begin_case("recovery exits from power-down");
    cmd(0, CMD_PDE);
    cmd(40, CMD_SRX);
    cmd(41, CMD_PDX);
    act(53, 6, 2, 49);
    end_case(0, "");

    begin_case("PDX leaves self-refresh asleep");
    cmd(0, CMD_SRE);
    cmd(16, CMD_PDX);
    act(32, 6, 0, 71);
    cmd(48, CMD_SRX);
    end_case(1, "ASLEEP");

    begin_case("SRX leaves power-down asleep");
    cmd(0, CMD_PDE);
    cmd(16, CMD_SRX);
    act(32, 6, 0, 72);
    cmd(48, CMD_PDX);
    end_case(1, "ASLEEP");

    begin_case("SRE with a bank open");
    act(0, 6, 3, 50);
    cmd(48, CMD_SRE);
    cmd(64, CMD_SRX);
    end_case(1, "SRE_OPEN");

    // Least time in power-down and self-refresh
    set_both("tPD", 30);
    set_both("tCSSR", 50);
    begin_case("PDX one tCK inside tPD");
    cmd(0, CMD_PDE);
    cmd(29, CMD_PDX);
    end_case(1, "tPD");

    begin_case("PDX at exact tPD");
    cmd(0, CMD_PDE);
    cmd(30, CMD_PDX);
    end_case(0, "");

    begin_case("SRX one tCK inside tCSSR");
    cmd(0, CMD_SRE);
    cmd(49, CMD_SRX);
    end_case(1, "tCSSR");

    begin_case("SRX at exact tCSSR");
    cmd(0, CMD_SRE);
    cmd(50, CMD_SRX);
    end_case(0, "");

    set_both("tPD", 0);
    set_both("tCSSR", 0);

    // Slot occupancy and fields
    begin_case("ACT in the last slot");
    act(7, 7, 0, 51);
    end_case(1, "OCC_SPAN");

    begin_case("PRE inside an ACT");
    act(0, 7, 1, 52);
    pre(1, 7, 2);
    end_case(1, "OCC_OVERLAP");

    begin_case("full legal cycle");
    act(0, 7, 2, 53);
    rd(24, 7, 2, 1);
    act(26, 0, 3, 53);
    pre(28, 0, 0);
    cmd(29, CMD_MRW);
    cmd(31, CMD_MPC);
    end_case(0, "");

    begin_case("bad code, rank and CAS address");
    put(0, CMD_NOP, 0, 0, 0);
    put(8, CMD_MRW, 0, 0, 0, 1'b0, 1'b1);
    act(16, 7, 3, 54);
    put(40, CMD_RD, 7, 3, 'h21);
    server_expect[base+5+rd_lat] = '0;
    edge_expect[base+5+rd_lat] = '0;
    end_case(3, "CMD_CODE RANK CAS_ADDR");

    begin_case("MRW while dram_reset_n is low");
    for (longint c = 0; c < 4; c++) reset_plan[base+c] = 1'b1;
    cmd(8, CMD_MRW);
    end_case(1, "DRAM_RESET");

    begin_case("MRW and MPC inside tRFC_AB");
    cmd(0, CMD_REFAB);
    cmd(1, CMD_MRW);
    cmd(3, CMD_MPC);
    cmd(4, CMD_MPC);
    end_case(0, "");

    begin_case("two RDs in one cycle");
    act(0, 0, 0, 57);
    act(9, 1, 0, 57);
    rd(24, 0, 0, 1);
    rd(29, 1, 0, 1);
    server_expect[base+3+rd_lat+1] = '0;
    edge_expect[base+3+rd_lat+1] = '0;
    end_case(2, "tCCD_S RD_BUS");

    begin_case("timing checks off");
    set_both("CHECK", 0);
    act(0, 0, 1, 58);
    rd(10, 0, 1, 1);
    end_case(0, "");
    set_both("CHECK", 1);

    // Refresh debt, 40 cycles per interval
    begin_case("refresh debt held at the limit");
    set_both("REFI", 40);
    set_both("POSTPONE", 1);
    set_both("REF_CHECK", 1);
    for (int i = 0; i < 4; i++) cmd((45 + 40 * i) * 8, CMD_REFAB);
    end_case(0, "");
    set_both("REF_CHECK", 0);
    expect_true(server_dimm.max_debt_seen() == 1 && edge_dimm.max_debt_seen() == 1,
                "max_debt_seen is 1");

    begin_case("refresh debt over the limit");
    set_both("REF_CHECK", 1);
    end_case(1, "REF_DEBT", 100);
    set_both("REF_CHECK", 0);

    begin_case("self-refresh freezes the debt");
    set_both("REFI", 60);
    set_both("POSTPONE", 1);
    set_both("REF_CHECK", 1);
    cmd(5 * 8, CMD_SRE);
    cmd(185 * 8, CMD_SRX);
    end_case(0, "");
    set_both("REF_CHECK", 0);
    set_both("POSTPONE", 2);

    // Activation blocking at 3
    begin_case("fourth ACT past the blocking threshold");
    set_both("RH_BLOCK", 3);
    cmd(0, CMD_REFAB);
    for (int i = 0; i < 4; i++) begin
      act(100 + 62 * i, 2, 3, 62);
      pre(140 + 62 * i, 2, 3);
    end
    cmd(344, CMD_REFAB);
    act(444, 2, 3, 62);
    end_case(1, "RH_BLOCK");
    expect_true(server_dimm.act_count(11) == 1, "act_count after REFAB");
    set_both("RH_BLOCK", 0);

    // Same-bank refresh: banks of one index in every group, rounds of four indices
    set_both("REF_SAME_BANK", 1);
    begin_case("REFSB round with ACTs to other banks");
    refsb(0, 0);
    refsb(8, 1);
    refsb(16, 2);
    refsb(24, 3);
    act(60, 0, 0, 80);
    act(69, 1, 1, 80);
    act(78, 2, 2, 80);
    end_case(0, "");
    expect_true(server_dimm.refsb_round_count() == 1 && edge_dimm.refsb_round_count() == 1,
                "one whole round counted");

    begin_case("REFSB twice to one index in a round");
    refsb(0, 0);
    refsb(8, 1);
    refsb(80, 0);
    refsb(88, 2);
    refsb(96, 3);
    end_case(1, "REFSB_ORDER");
    expect_true(!server_dimm.round_partly_done() && !edge_dimm.round_partly_done(),
                "round closed after all four indices");

    begin_case("REFSB with a covered bank open");
    act(0, 5, 2, 81);
    act(9, 6, 1, 81);
    refsb(50, 2);
    pre(52, 6, 1);
    refsb(70, 1);
    refsb(78, 0);
    refsb(86, 3);
    end_case(1, "REF_OPEN");

    begin_case("REFSB one tCK inside tRP");
    act(0, 4, 3, 82);
    pre(40, 4, 3);
    refsb(57, 3);
    refsb(65, 0);
    refsb(73, 1);
    refsb(81, 2);
    end_case(1, "tRP");

    begin_case("REFSB at exact tRP");
    act(0, 4, 3, 82);
    pre(40, 4, 3);
    refsb(58, 3);
    refsb(66, 0);
    refsb(74, 1);
    refsb(82, 2);
    end_case(0, "");

    begin_case("ACT one tCK inside tRFC_SB");
    refsb(0, 1);
    refsb(8, 0);
    refsb(16, 2);
    refsb(24, 3);
    act(59, 3, 1, 83);
    end_case(1, "tRFC_SB");

    begin_case("ACTs to other indices inside tRFC_SB, and one at exact tRFC_SB");
    refsb(0, 0);
    refsb(8, 1);
    refsb(16, 3);
    refsb(80, 2);
    act(88, 0, 0, 84);
    act(97, 1, 1, 84);
    act(106, 2, 3, 84);
    act(140, 7, 2, 84);
    end_case(0, "");

    begin_case("PRE to a bank inside tRFC_SB");
    refsb(0, 2);
    refsb(8, 0);
    refsb(16, 1);
    refsb(24, 3);
    pre(40, 3, 2);
    end_case(1, "tRFC_SB");

    begin_case("REFSB to a busy index and REFAB inside tRFC_SB");
    refsb(0, 0);
    refsb(8, 1);
    refsb(16, 2);
    refsb(24, 3);
    refsb(59, 0);
    refsb(70, 1);
    refsb(78, 2);
    refsb(86, 3);
    cmd(145, CMD_REFAB);
    end_case(2, "tRFC_SB tRFC_SB");

    begin_case("REFAB ends a same-bank round");
    refsb(0, 0);
    refsb(8, 1);
    cmd(100, CMD_REFAB);
    refsb(200, 0);
    refsb(208, 1);
    refsb(216, 2);
    refsb(224, 3);
    end_case(0, "");
    expect_true(!server_dimm.round_partly_done(), "REFAB closed the split round");

    begin_case("self-refresh entry inside a same-bank round");
    refsb(0, 0);
    cmd(70, CMD_SRE);
    cmd(100, CMD_SRX);
    refsb(210, 1);
    refsb(218, 2);
    refsb(226, 3);
    end_case(1, "SRE_ROUND");

    // tREFSBRD at 30 against tRFC_SB at 60
    set_both("tREFSBRD", 30);
    begin_case("ACT to another index one tCK inside tREFSBRD");
    refsb(0, 0);
    act(29, 1, 1, 95);
    pre(69, 1, 1);
    refsb(90, 1);
    refsb(120, 2);
    refsb(150, 3);
    end_case(1, "tREFSBRD");

    begin_case("ACT to another index at exact tREFSBRD");
    refsb(0, 0);
    act(30, 1, 1, 95);
    pre(70, 1, 1);
    refsb(90, 1);
    refsb(120, 2);
    refsb(150, 3);
    end_case(0, "");

    begin_case("REFSB to another index one tCK inside tREFSBRD");
    refsb(0, 0);
    refsb(29, 1);
    refsb(60, 2);
    refsb(90, 3);
    end_case(1, "tREFSBRD");

    begin_case("REFSB to another index at exact tREFSBRD");
    refsb(0, 0);
    refsb(30, 1);
    refsb(60, 2);
    refsb(90, 3);
    end_case(0, "");

    begin_case("ACT to the refreshed index inside tREFSBRD counts once");
    refsb(0, 2);
    act(20, 3, 2, 96);
    pre(60, 3, 2);
    refsb(100, 0);
    refsb(130, 1);
    refsb(160, 3);
    end_case(1, "tRFC_SB");

    begin_case("RFMSB inside tREFSBRD of a REFSB, and an ACT inside tREFSBRD of the RFMSB");
    refsb(0, 0);
    put(29, CMD_RFMSB, 0, 1, 0);
    act(58, 2, 2, 97);
    pre(98, 2, 2);
    refsb(90, 1);
    refsb(120, 2);
    refsb(150, 3);
    end_case(2, "tREFSBRD tREFSBRD");

    // tREFSBRD at 70, longer than tRFC_SB at 60, so it also holds an ACT to the refreshed index
    set_both("tREFSBRD", 70);
    begin_case("ACT to the refreshed index after tRFC_SB, one tCK inside a longer tREFSBRD");
    refsb(0, 2);
    act(69, 3, 2, 98);
    pre(109, 3, 2);
    refsb(140, 0);
    refsb(210, 1);
    refsb(280, 3);
    end_case(1, "tREFSBRD");

    begin_case("ACT to the refreshed index at exact tREFSBRD, longer than tRFC_SB");
    refsb(0, 2);
    act(70, 3, 2, 98);
    pre(110, 3, 2);
    refsb(140, 0);
    refsb(210, 1);
    refsb(280, 3);
    end_case(0, "");
    set_both("tREFSBRD", 0);

    set_both("REF_SAME_BANK", 0);
    begin_case("REFSB in all-bank mode");
    refsb(0, 0);
    refsb(8, 1);
    refsb(16, 2);
    refsb(24, 3);
    end_case(4, "REFSB_MODE REFSB_MODE REFSB_MODE REFSB_MODE");

    // Refresh management
    begin_case("RFMAB with a bank open, ACT one tCK inside tRFC_AB");
    act(0, 2, 2, 85);
    cmd(50, CMD_RFMAB);
    act(149, 2, 2, 85);
    end_case(2, "REF_OPEN tRFC_AB");

    begin_case("RFMSB one tCK inside tRP, ACT one tCK inside tRFC_SB");
    act(0, 3, 3, 86);
    pre(40, 3, 3);
    put(57, CMD_RFMSB, 0, 3, 0);
    act(116, 4, 3, 86);
    act(137, 5, 2, 86);
    end_case(2, "tRP tRFC_SB");

    begin_case("REFAB, RFMSB and ACT at exact tRFC_AB and tRFC_SB, RFMSB outside rounds");
    cmd(0, CMD_RFMAB);
    cmd(100, CMD_REFAB);
    put(200, CMD_RFMSB, 0, 1, 0);
    act(260, 4, 1, 87);
    end_case(0, "");

    begin_case("PREA inside tRFC_SB of an RFMSB");
    put(0, CMD_RFMSB, 0, 2, 0);
    cmd(59, CMD_PREA);
    end_case(1, "tRFC_SB");

    // Rolling activation count: threshold 5, REF takes 2 off, RFM 3
    set_both("RH_BLOCK", 5);
    set_both("RH_REF_DEC", 2);
    set_both("RH_RFM_DEC", 3);
    acts_before = server_dimm.total_acts(5);
    begin_case("rolling count through REFAB and RFMSB past the blocking threshold");
    for (int i = 0; i < 5; i++) begin
      act(62 * i, 1, 1, 88);
      pre(62 * i + 40, 1, 1);
    end
    cmd(310, CMD_REFAB);
    act(410, 1, 1, 88);
    pre(450, 1, 1);
    act(472, 1, 1, 88);
    pre(512, 1, 1);
    put(530, CMD_RFMSB, 0, 1, 0);
    for (int i = 0; i < 4; i++) begin
      act(600 + 62 * i, 1, 1, 88);
      pre(640 + 62 * i, 1, 1);
    end
    end_case(1, "RH_BLOCK");
    expect_true(server_dimm.act_count(5) == 6 && edge_dimm.act_count(5) == 6 &&
                server_dimm.max_act_count(5) >= 6 && server_dimm.total_acts(5) == acts_before + 11,
                "rolling count 5 - 2 + 2 - 3 + 4");

    begin_case("rolling count floored at zero");
    cmd(0, CMD_RFMAB);
    cmd(120, CMD_RFMAB);
    cmd(240, CMD_RFMAB);
    act(360, 1, 1, 89);
    end_case(0, "");
    expect_true(server_dimm.act_count(5) == 1 && edge_dimm.act_count(5) == 1,
                "rolling count floored at zero");

    set_both("REF_SAME_BANK", 1);
    begin_case("REFSB decrements only its own index");
    act(0, 1, 1, 90);
    act(9, 2, 0, 90);
    pre(40, 1, 1);
    pre(49, 2, 0);
    act(62, 1, 1, 90);
    pre(102, 1, 1);
    refsb(130, 0);
    refsb(138, 2);
    refsb(146, 3);
    end_case(0, "");
    expect_true(server_dimm.act_count(5) == 3 && server_dimm.act_count(8) == 0,
                "other indices leave the count");
    begin_case("REFSB of the bank's own index");
    refsb(0, 1);
    end_case(0, "");
    expect_true(server_dimm.act_count(5) == 1 && edge_dimm.act_count(5) == 1,
                "own index takes its decrement");
    set_both("REF_SAME_BANK", 0);

    // A DRAM reset keeps counts and history, like a controller reset the DIMM does not see
    begin_case("activation count kept through a DRAM reset");
    act(0, 1, 1, 91);
    for (longint c = 10; c < 14; c++) reset_plan[base+c] = 1'b1;
    pre(160, 1, 1);
    end_case(0, "");
    expect_true(server_dimm.act_count(5) == 2 && edge_dimm.act_count(5) == 2,
                "count kept through a DRAM reset");

    // The DRAM does not see a controller reset, so its timing and counts run on
    begin_case("ACT inside tRC across a controller reset");
    act(0, 1, 1, 92);
    pre(40, 1, 1);
    for (longint c = 5; c < 7; c++) ctrl_reset_plan[base+c] = 1'b1;
    act(61, 1, 1, 92);
    pre(120, 1, 1);
    end_case(1, "tRC");
    expect_true(server_dimm.act_count(5) == 4 && edge_dimm.act_count(5) == 4,
                "count kept through a controller reset");
    set_both("RH_BLOCK", 0);
    set_both("RH_REF_DEC", 1 << RhCountW);
    set_both("RH_RFM_DEC", 1 << RhCountW);

    // Self-refresh and power-down entry and debt, 40 cycles per interval
    begin_case("SRE one tCK inside tRP");
    act(0, 7, 0, 92);
    pre(40, 7, 0);
    cmd(57, CMD_SRE);
    cmd(80, CMD_SRX);
    end_case(1, "tRP");

    begin_case("SRE one tCK inside tRFC_AB");
    cmd(0, CMD_REFAB);
    cmd(99, CMD_SRE);
    cmd(120, CMD_SRX);
    end_case(1, "tRFC_AB");

    begin_case("SRE in power-down and PDE twice");
    cmd(0, CMD_PDE);
    cmd(8, CMD_SRE);
    cmd(16, CMD_PDE);
    cmd(40, CMD_PDX);
    end_case(2, "ASLEEP ASLEEP");

    begin_case("self-refresh entry at the debt limit");
    set_both("REFI", 40);
    set_both("POSTPONE", 1);
    set_both("REF_CHECK", 1);
    cmd(50 * 8, CMD_SRE);
    cmd(60 * 8, CMD_SRX);
    cmd(74 * 8, CMD_REFAB);
    end_case(1, "SRE_DEBT");
    set_both("REF_CHECK", 0);

    begin_case("power-down does not freeze the debt");
    set_both("REF_CHECK", 1);
    cmd(16, CMD_PDE);
    cmd(60 * 8, CMD_PDX);
    end_case(1, "REF_DEBT");
    set_both("REF_CHECK", 0);

    // Frozen from SRE at cycle 30 until tXS after SRX at cycle 100: owed 1 near cycle 122 and 2
    // near 162. Resuming at SRX would owe 2 near 148, and never freezing near 78.
    begin_case("debt resumes tXS after SRX");
    set_both("REF_CHECK", 1);
    cmd(30 * 8, CMD_SRE);
    cmd(100 * 8, CMD_SRX);
    end_case(0, "", 155);
    set_both("REF_CHECK", 0);

    begin_case("debt past its limit after a self-refresh exit");
    set_both("REF_CHECK", 1);
    cmd(30 * 8, CMD_SRE);
    cmd(100 * 8, CMD_SRX);
    end_case(1, "REF_DEBT", 170);
    set_both("REF_CHECK", 0);

    begin_case("debt kept through a controller reset");
    set_both("POSTPONE", 2);
    set_both("REF_CHECK", 1);
    for (longint c = 50; c < 55; c++) ctrl_reset_plan[base+c] = 1'b1;
    cmd(95 * 8, CMD_REFAB);
    cmd(110 * 8, CMD_REFAB);
    end_case(0, "");
    set_both("REF_CHECK", 0);
    set_both("POSTPONE", 1);
    expect_true(server_dimm.max_debt_seen() == 2 && edge_dimm.max_debt_seen() == 2,
                "debt reached 2 across a controller reset");

    begin_case("same-bank debt held by whole rounds");
    set_both("REF_SAME_BANK", 1);
    set_both("REF_CHECK", 1);
    for (int i = 0; i < 4; i++)
      for (int k = 0; k < 4; k++) refsb((45 + 40 * i) * 8 + 8 * k, k);
    end_case(0, "");
    set_both("REF_CHECK", 0);
    expect_true(server_dimm.max_debt_seen() == 1 && edge_dimm.max_debt_seen() == 1,
                "same-bank max_debt_seen is 1");

    begin_case("same-bank debt past its limit with a round partly done");
    set_both("REF_CHECK", 1);
    refsb(16, 0);
    refsb(24, 1);
    refsb(32, 2);
    refsb(720, 3);
    for (int k = 0; k < 4; k++) refsb(800 + 8 * k, k);
    end_case(1, "REF_DEBT", 100);
    set_both("REF_CHECK", 0);
    set_both("REF_SAME_BANK", 0);
    set_both("POSTPONE", 2);

    // Data path
    word_a = pattern(63);
    begin_case("write then read back");
    act(0, 0, 0, 63);
    wr(20, 0, 0, 5, word_a);
    rd(56, 0, 0, 5, 1'b0, word_a, word_a);
    rd(68, 0, 0, 6);
    end_case(0, "");
    expect_true(server_dimm.line_written(0, 0, 63, 5) && !server_dimm.line_written(0, 0, 63, 6),
                "line_written");
    server_dimm.peek_line(0, 0, 63, 5, peeked);
    expect_true(peeked == word_a, "peek_line");

    word_b = pattern(64);
    begin_case("read issued before its write word arrives");
    wr_dly = 8;
    set_both("WR_DLY", 8);
    act(0, 0, 1, 64);
    wr(20, 0, 1, 1, word_b);
    rd(56, 0, 1, 1, 1'b0, word_b, word_b);
    end_case(0, "");
    wr_dly = 4;
    set_both("WR_DLY", 4);

    word_c = pattern(65);
    word_d = pattern(66);
    begin_case("read keeps its data ahead of a later write");
    rd_lat = 10;
    set_both("RD_LAT", 10);
    act(0, 0, 2, 65);
    wr(20, 0, 2, 1, word_c);
    rd(56, 0, 2, 1, 1'b0, word_c, word_c);
    wr(72, 0, 2, 1, word_d);
    rd(107, 0, 2, 1, 1'b0, word_d, word_d);
    end_case(0, "");
    rd_lat = 5;
    set_both("RD_LAT", 5);

    begin_case("missing write word");
    act(0, 0, 3, 66);
    wr(20, 0, 3, 1, '0, 1'b0, 1'b0);
    rd(56, 0, 3, 1, 1'b0, '1, '1);
    end_case(1, "WDATA_MISSING");
    expect_true(server_dimm.line_undefined(0, 3, 66, 1), "line_undefined after a missing word");

    begin_case("unexpected write word");
    write_plan[base+3] = pattern(67);
    end_case(1, "WDATA_UNEXPECTED");

    begin_case("write word lost to a controller reset");
    act(0, 1, 0, 68);
    wr(20, 1, 0, 1, '0, 1'b0, 1'b0);
    for (longint c = 3; c < 9; c++) ctrl_reset_plan[base+c] = 1'b1;
    rd(96, 1, 0, 1, 1'b0, '1, '1);
    end_case(0, "");
    expect_true(edge_dimm.line_undefined(1, 0, 68, 1), "line_undefined after a reset");

    begin_case("write word lost to a DRAM reset");
    act(0, 1, 0, 70);
    wr(20, 1, 0, 1, '0, 1'b0, 1'b0);
    for (longint c = 3; c < 9; c++) reset_plan[base+c] = 1'b1;
    rd(96, 1, 0, 1, 1'b0, '1, '1);
    end_case(0, "");

    begin_case("missing write word after a controller reset has ended");
    for (longint c = 0; c < 3; c++) ctrl_reset_plan[base+c] = 1'b1;
    act(40, 1, 1, 73);
    wr(60, 1, 1, 1, '0, 1'b0, 1'b0);
    rd(96, 1, 1, 1, 1'b0, '1, '1);
    end_case(1, "WDATA_MISSING");

    // Symbol flips, expected bits worked out from the symbol mapping tables
    word_a = pattern(69);
    server_word = word_a;
    server_word[40*6+12+:4] ^= 4'h5;
    server_word[40*7+12+:4] ^= 4'hA;
    server_word[40*0+32+:4] ^= 4'hC;
    server_word[40*1+32+:4] ^= 4'h3;
    server_word[40*14+36+:4] ^= 4'h1;
    server_word[40*15+36+:4] ^= 4'h8;
    server_word[40*4+28+:4] ^= 4'h6;
    server_word[40*5+28+:4] ^= 4'h6;
    edge_word = word_a;
    edge_word[40*6+24+:8] ^= 8'hA5;
    edge_word[40*0+32+:8] ^= 8'h3C;
    edge_word[40*15+32+:8] ^= 8'h81;
    edge_word[40*5+24+:8] ^= 8'h66;
    begin_case("symbol flips and their removal");
    act(0, 1, 1, 69);
    wr(20, 1, 1, 1, word_a);
    rd(96, 1, 1, 1, 1'b0, server_word, edge_word);
    rd(192, 1, 1, 1, 1'b0, word_a, word_a);
    wait_until(base + 10);
    server_dimm.inject_symbol(1, 1, 69, 1, 3, 5, 8'hA5);
    server_dimm.inject_symbol(1, 1, 69, 1, 0, 0, 8'h3C);
    server_dimm.inject_symbol(1, 1, 69, 1, 7, 1, 8'h81);
    server_dimm.inject_symbol(1, 1, 69, 1, 2, 9, 8'h66);
    edge_dimm.inject_symbol(1, 1, 69, 1, 3, 5, 8'hA5);
    edge_dimm.inject_symbol(1, 1, 69, 1, 0, 0, 8'h3C);
    edge_dimm.inject_symbol(1, 1, 69, 1, 7, 1, 8'h81);
    edge_dimm.inject_symbol(1, 1, 69, 1, 2, 9, 8'h66);
    wait_until(base + 20);
    server_dimm.clear_faults();
    edge_dimm.clear_faults();
    end_case(0, "");

    word_a = pattern(70);
    server_word = word_a;
    edge_word = word_a;
    for (int b = 0; b < DramBeats; b++) begin
      server_word[40*b+16+:4] = 4'h9;
      edge_word[40*b+32+:8] = 8'h3C;
    end
    begin_case("stuck devices and their removal");
    act(0, 1, 2, 70);
    wr(20, 1, 2, 1, word_a);
    rd(96, 1, 2, 1, 1'b0, server_word, edge_word);
    rd(192, 1, 2, 1, 1'b0, word_a, word_a);
    wait_until(base + 10);
    server_dimm.inject_device(4, 8'h09, 1'b1);
    edge_dimm.inject_device(4, 8'h3C, 1'b1);
    wait_until(base + 20);
    server_dimm.clear_faults();
    edge_dimm.clear_faults();
    end_case(0, "");

    // Scrub writes. The flip 0x05 at server position 6 of codeword 3 is the low nibble of beat
    // 6 on DQ[19:16], which is edge position 4 of that codeword, so both models store the same
    // word and read one correctable symbol.
    begin_case("scrub word of a corrected read");
    act(0, 1, 3, 71);
    wr(20, 1, 3, 1, '0);
    wait_until(base + 10);
    server_dimm.inject_symbol(1, 3, 71, 1, 3, 6, 8'h05);
    edge_dimm.inject_symbol(1, 3, 71, 1, 3, 4, 8'h05);
    server_dimm.peek_line(1, 3, 71, 1, server_word);
    edge_dimm.peek_line(1, 3, 71, 1, edge_word);
    expect_true(server_word == edge_word && server_word != '0,
                "scrub case flips one shared symbol");
    rd(96, 1, 3, 1, 1'b0, server_word, edge_word);
    server_dimm.expect_scrub_write(1, 3, 71, 1);
    edge_dimm.expect_scrub_write(1, 3, 71, 1);
    wr(112, 1, 3, 1, '0);
    end_case(0, "");

    begin_case("scrub word left uncorrected");
    act(0, 1, 3, 72);
    wr(20, 1, 3, 2, '0);
    wait_until(base + 10);
    server_dimm.inject_symbol(1, 3, 72, 2, 3, 6, 8'h05);
    edge_dimm.inject_symbol(1, 3, 72, 2, 3, 4, 8'h05);
    server_dimm.peek_line(1, 3, 72, 2, server_word);
    rd(96, 1, 3, 2, 1'b0, server_word, server_word);
    server_dimm.expect_scrub_write(1, 3, 72, 2);
    edge_dimm.expect_scrub_write(1, 3, 72, 2);
    wr(112, 1, 3, 2, server_word);
    end_case(2, "SCRUB_CW SCRUB_DATA");
    server_dimm.clear_faults();
    edge_dimm.clear_faults();

    expect_true(server_dimm.command_count(32'(CMD_REFAB)) == server_dimm.refresh_count() &&
                server_dimm.refresh_count() == 24, "REFAB count");
    repeat (20) @(negedge clk);
    between_cases();
    $display("dimm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dimm self-test failed");
    $finish;
  end

endmodule
