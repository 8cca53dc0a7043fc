// Top-level tests of requests from several ports meeting on one line, and of PHY delays that
// differ between the channels

// ---------------------------------------------------------------------------
// Common steps
// ---------------------------------------------------------------------------

// A list that only waits holds every scheduler while the ports go on taking requests
task automatic probe_hold(int unsigned cycles);
  cmb_list_op_t list[$];
  list.push_back(cmb_apb_driver::op(0, 0, cycles));
  list.push_back(cmb_apb_driver::op(ListOpEnd, 0, 0));
  apb.load_list(list);
  apb.start_list(1'b0);
endtask

function automatic bit probe_port_quiet(int p);
  return master[p].aw_q.size() == 0 && master[p].w_q.size() == 0 && master[p].aw_cur == null
      && master[p].ar_q.size() == 0 && master[p].ar_cur == null;
endfunction

function automatic cmb_axi_burst probe_burst(int p, bit write, longint unsigned addr, int beats,
                                             int size, int burst, bit [7:0] id, bit [3:0] qos,
                                             int unsigned partial_pct);
  cmb_axi_burst b;
  b = master[p].make(write, addr, beats, size, burst, id);
  b.qos = qos;
  b.compute();
  if (write) master[p].fill_data(b, partial_pct);
  return b;
endfunction

// ---------------------------------------------------------------------------
// Read from another port in the cycle after a write's B
// ---------------------------------------------------------------------------

// Under the reset map line L is on subchannel L mod NumSc, so every burst of a few lines
// touches every subchannel.
localparam longint unsigned RabBase = 64'h3_0000;
localparam longint unsigned RabFlood = 64'h5_0000;
localparam int unsigned RabHold = 220;
// Port 0's B must come at least this long after its AW when one of its lines waits for the
// full write queue
localparam int unsigned RabHeld = 80;

int unsigned rab_reached[MaxSc];
int unsigned rab_rounds[MaxSc];

// One round on subchannel x. While the schedulers are held, the flooding ports fill x's write
// queue. Port 0 then writes a burst over every subchannel, so its lines on x wait at the head of
// its FIFO while the others are queued. Port 1 races a partial write to the first of those lines,
// and another port reads the whole span before any B. In the cycle after port 0's B handshake
// the readers send their ARs: the whole span, the first line on x alone, and the burst's own
// shape. By the ordering rules those reads must return port 0's bytes, or port 1's where port 1's
// write is not ordered before port 0's, which the scoreboard checks byte by byte.
task automatic rab_round(int unsigned round, int unsigned x, int unsigned shape);
  int unsigned depth;
  int first_flooder;
  int flooders;
  int race_reader;
  longint unsigned base;
  longint unsigned start;
  longint unsigned span_lo;
  longint unsigned span_lines;
  longint unsigned x_line;
  cmb_axi_burst w;
  cmb_axi_burst race_w;
  cmb_axi_burst after[$];
  int after_port[$];
  int beats;
  int size;
  int kind;
  int unsigned partial_pct;
  int waited;
  bit all_next;
  bit held;

  depth = Edge ? 16 : 32;
  first_flooder = (NumPorts > 2) ? int'(NumPorts) / 2 : 1;
  flooders = int'(NumPorts) - first_flooder;
  race_reader = (NumPorts > 2) ? 2 : 1;
  base = RabBase + 64 * round;

  // Shapes: whole lines, partial lines with x first and last, a WRAP that wraps inside a line,
  // and narrow beats that cut the first and last line
  case (shape)
    0: begin
      start = (base + 1) << 6;
      beats = 2 * int'(NumSc);
      size = 5;
      kind = BURST_INCR;
      partial_pct = 0;
    end
    1: begin
      start = (base + x) << 6;
      beats = 2 * (int'(NumSc) + 1);
      size = 5;
      kind = BURST_INCR;
      partial_pct = 60;
    end
    2: begin
      start = ((base + 8 + (x + 3) % NumSc) << 6) + 32;
      beats = 16;
      size = 5;
      kind = BURST_WRAP;
      partial_pct = 40;
    end
    default: begin
      start = ((base + x) << 6) + 48;
      beats = 4 * int'(NumSc) + 2;
      size = 4;
      kind = BURST_INCR;
      partial_pct = 30;
    end
  endcase
  w = probe_burst(0, 1'b1, start, beats, size, kind, 8'h11, 4'h0, partial_pct);
  x_line = 0;
  for (int k = w.piece_line.size() - 1; k >= 0; k--)
    if (cfg.map_line(w.piece_line[k]).sc == x) x_line = w.piece_line[k];
  check(cfg.map_line(x_line).sc == x, $sformatf("round %0d: no line of the burst on s%0d", round,
                                                 x));
  span_lo = w.piece_line[0];
  foreach (w.piece_line[k]) if (w.piece_line[k] < span_lo) span_lo = w.piece_line[k];
  span_lines = 0;
  foreach (w.piece_line[k])
    if (w.piece_line[k] - span_lo + 1 > span_lines) span_lines = w.piece_line[k] - span_lo + 1;

  // Fill the write queue of x behind the hold
  probe_hold(RabHold);
  for (int p = first_flooder; p < int'(NumPorts); p++)
    for (int k = 0; k < int'(depth) / flooders; k++) begin
      cmb_axi_burst b;
      longint unsigned line;
      line = RabFlood + NumSc * (round * depth + (p - first_flooder) * (depth / flooders) + k) + x;
      b = line_write(p, line, 8'h40);
      b.qos = 4'hF;
      send(p, b);
    end
  waited = 0;
  for (int p = first_flooder; p < int'(NumPorts); p++)
    while (!probe_port_quiet(p) && waited < int'(RabHold)) begin
      @(posedge clk);
      waited++;
    end
  wait_cycles(12);

  // Port 0's burst, then the racing write and read once its AW is in
  send(0, w);
  while (w.addr_time < 0 && waited < int'(RabHold)) begin
    @(posedge clk);
    waited++;
  end
  race_w = partial_write(1, x_line, {test_rng.next(), test_rng.next()}, 8'h21);
  race_w.qos = 4'h0;
  send(1, race_w);
  send(race_reader, probe_burst(race_reader, 1'b0, span_lo << 6, 2 * int'(span_lines), 5,
                                BURST_INCR, 8'h22, 4'hF, 0));

  // The readers' ARs go out at the falling edge after the edge of port 0's B handshake
  waited = 0;
  while (!(master[0].s_bvalid && master[0].s_bready && sb.wr_open[0].size() > 0
           && sb.wr_open[0][0] == w) && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  after.push_back(probe_burst(1, 1'b0, span_lo << 6, 2 * int'(span_lines), 5, BURST_INCR, 8'h31,
                              4'hF, 0));
  after_port.push_back(1);
  if (NumPorts > 2) begin
    after.push_back(line_read(2, x_line, 8'h32));
    after[$].qos = 4'hF;
    after_port.push_back(2);
    after.push_back(probe_burst(3, 1'b0, start, beats, size, kind, 8'h33, 4'hF, 0));
    after_port.push_back(3);
  end
  foreach (after[k]) begin
    check(master[after_port[k]].ar_cur == null && master[after_port[k]].ar_q.size() == 0,
          $sformatf("round %0d: p%0d still has an AR waiting at port 0's B", round,
                    after_port[k]));
    send(after_port[k], after[k]);
  end
  apb.wait_list_done();
  drain();

  held = w.b_time >= 0 && w.b_time - w.addr_time >= RabHeld;
  all_next = 1'b1;
  foreach (after[k]) if (after[k].addr_time != w.b_time + 1) all_next = 1'b0;
  $display("read_after_b round %0d s%0d shape %0d: %0d lines from line 0x%0h, AW %0d B %0d, ARs after B at%s",
           round, x, shape, w.piece_line.size(), span_lo, w.addr_time, w.b_time,
           $sformatf(" %0d", after[0].addr_time - w.b_time));
  rab_rounds[x]++;
  check(held, $sformatf(
        "scenario not reached: round %0d, port 0's B came %0d cycles after its AW, its line on s%0d was not held",
        round, w.b_time - w.addr_time, x));
  check(all_next, $sformatf(
        "scenario not reached: round %0d, not every read's AR came in the cycle after port 0's B",
        round));
  if (held && all_next) rab_reached[x]++;
endtask

task automatic test_read_after_b();
  cfg.set_reference_refresh();
  bring_up();
  backpressure(0, 100);
  foreach (rab_reached[s]) begin
    rab_reached[s] = 0;
    rab_rounds[s] = 0;
  end

  // Known old contents, so a read that overtakes a write returns bytes that are no longer allowed
  for (int round = 0; round < 4 * int'(NumSc); round++)
    for (int i = 0; i < 16; i++)
      send(i % NumPorts, line_write(i % NumPorts, RabBase + 64 * round + i, 8'(i % 4)));
  drain();
  apb.wait_idle();

  for (int round = 0; round < 4 * int'(NumSc); round++)
    rab_round(round, round % NumSc, round / NumSc);

  // Every line once more from the last port
  backpressure(0, 100);
  for (int round = 0; round < 4 * int'(NumSc); round++)
    send(NumPorts - 1, line_read(NumPorts - 1, RabBase + 64 * round, 8'h7, 16));
  drain();
  for (int s = 0; s < int'(NumSc); s++) begin
    $display("read_after_b s%0d: %0d of %0d rounds reached", s, rab_reached[s], rab_rounds[s]);
    check(rab_reached[s] == 4, $sformatf("scenario not reached on s%0d: %0d of 4 rounds", s,
                                         rab_reached[s]));
  end
endtask

// ---------------------------------------------------------------------------
// PHY delays that differ between the channels
// ---------------------------------------------------------------------------

// RD_LAT and WR_DLY of channel 0, then of channel 1. The single-channel builds use the first
// pair of each setting.
localparam int unsigned PdsSettings = 4;
localparam longint unsigned PdsBase = 64'h6_0000;
int unsigned pds_delay[PdsSettings][4] = '{
    '{8, 6, 19, 13}, '{23, 31, 1, 3}, '{5, 4, 6, 5}, '{1, 3, 31, 30}
};

// Slot watch: the port that owns each line of the write phase, and the fetch of each WR
bit          pds_on = 1'b0;
longint      pds_now = 0;
logic [RowW-1:0] pds_row[MaxSc][NumBanks];
int unsigned pds_rd_lat[2];
int unsigned pds_wr_dly[2];
int          pds_owner[longint unsigned];
longint      pds_word_at[longint unsigned];
int unsigned pds_parity_count[MaxSc];
int          pds_parity_seen = -1;
int unsigned pds_parity_bad = 0;
bit [1:0]    pds_fetch[longint unsigned];
int unsigned pds_fetch_meet = 0;
int unsigned pds_both_words = 0;

always @(negedge clk) begin
  bit ch_word[2];
  pds_now++;
  ch_word = '{1'b0, 1'b0};
  for (int s = 0; s < NumSc; s++) begin
    if (phy_rddata_valid[s] === 1'b1) ch_word[s/2] = 1'b1;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      longint unsigned key;
      int unsigned ch;
      slot = phy_slot[s][k];
      if (!pds_on || slot.valid !== 1'b1 || !rst_n) continue;
      ch = s / 2;
      if (slot.cmd == CMD_ACT) pds_row[s][{slot.bg, slot.ba}] = slot.addr;
      if (slot.cmd != CMD_RD && slot.cmd != CMD_WR) continue;
      key = cmb_tb_cfg::dram_key(s, slot.bg, slot.ba, pds_row[s][{slot.bg, slot.ba}],
                                 slot.addr[10:4]);
      if (slot.cmd == CMD_RD) pds_word_at[key] = pds_now + pds_rd_lat[ch];
      else if (pds_owner.exists(key)) begin
        int parity;
        longint fetch_at;
        fetch_at = pds_now + pds_wr_dly[ch] - 2;
        parity = int'((pds_now + pds_wr_dly[ch] + pds_owner[key] + s % 2) % 2);
        pds_parity_count[s]++;
        if (pds_parity_seen < 0) pds_parity_seen = parity;
        else if (parity != pds_parity_seen) begin
          pds_parity_bad++;
          if (pds_parity_bad <= 4)
            $display("[%0t] PROBE: s%0d WR of port %0d's line at %0d with WR_DLY %0d breaks the fetch rule",
                     $time, s, pds_owner[key], pds_now, pds_wr_dly[ch]);
        end
        if (pds_fetch.exists(fetch_at * 8 + pds_owner[key]))
          pds_fetch[fetch_at*8+pds_owner[key]] |= 2'(1 << ch);
        else pds_fetch[fetch_at*8+pds_owner[key]] = 2'(1 << ch);
        if (pds_fetch[fetch_at*8+pds_owner[key]] == 2'b11) pds_fetch_meet++;
      end
    end
  end
  if (ch_word[0] && ch_word[1]) pds_both_words++;
end

// New delays with traffic disabled and the block idle, for the block and the DIMM models
task automatic pds_program(int unsigned setting);
  apb.write(RegCtrl, 0);
  apb.wait_idle();
  wait_cycles(2 * 32 + 8);
  cfg.rd_lat = pds_delay[setting][0];
  cfg.wr_dly = pds_delay[setting][1];
  cfg.rd_lat1 = pds_delay[setting][2];
  cfg.wr_dly1 = pds_delay[setting][3];
  apb.write(RegPhyDly, (cfg.rd_lat & 63) | ((cfg.wr_dly & 63) << 8));
  if (Channels > 1) apb.write(RegPhyDly1, (cfg.rd_lat1 & 63) | ((cfg.wr_dly1 & 63) << 8));
  dimm_phy_delays();
  pds_rd_lat = '{cfg.rd_lat, cfg.rd_lat1};
  pds_wr_dly = '{cfg.wr_dly, cfg.wr_dly1};
  apb.write(RegCtrl, 1);
endtask

// One setting: every port writes its own lines on every subchannel, full and partial, all at
// once, so each port's W beats keep both channels fetching it for longer than the two WR_DLY
// differ; each port then reads pairs of lines with one ID, the first on the channel with the
// longer RD_LAT; then random bursts of every shape over shared lines with R held back
task automatic pds_setting(int unsigned setting);
  longint unsigned base;
  longint unsigned own_lines;
  int unsigned parity_before[MaxSc];
  int unsigned meet_before;
  int unsigned both_before;
  int unsigned reversed;
  int unsigned pairs;
  int unsigned slow;
  longint unsigned pair_line[MaxPorts][8];
  base = PdsBase + 64'h1000 * setting;
  own_lines = 16 * NumSc;
  pds_program(setting);
  foreach (parity_before[s]) parity_before[s] = pds_parity_count[s];
  meet_before = pds_fetch_meet;
  both_before = pds_both_words;

  // Own lines, full and partial, every port at once
  backpressure(0, 100);
  for (int p = 0; p < int'(NumPorts); p++)
    for (int i = 0; i < int'(own_lines); i++)
      pds_owner[cfg.line_key(base + 64 * p + i)] = p;
  for (int i = 0; i < int'(own_lines); i++)
    for (int p = 0; p < int'(NumPorts); p++)
      if (i % 2 == 0) send(p, line_write(p, base + 64 * p + i, 8'(i % 4)));
      else send(p, partial_write(p, base + 64 * p + i, {test_rng.next(), test_rng.next()},
                                 8'(i % 4)));
  drain();

  // Same-ID pairs, the slow channel's line first
  slow = (Channels > 1 && cfg.rd_lat1 > cfg.rd_lat) ? 1 : 0;
  for (int p = 0; p < int'(NumPorts); p++)
    for (int j = 0; j < 4; j++) begin
      pair_line[p][2*j] = base + 64 * p + 4 * j + 2 * slow;
      pair_line[p][2*j+1] = base + 64 * p + 4 * j + 2 * (1 - slow) + 1;
      send(p, line_read(p, pair_line[p][2*j], 8'h50));
      send(p, line_read(p, pair_line[p][2*j+1], 8'h50));
    end
  drain();
  reversed = 0;
  pairs = 0;
  for (int p = 0; p < int'(NumPorts); p++)
    for (int j = 0; j < 4; j++) begin
      longint unsigned key_first;
      longint unsigned key_second;
      key_first = cfg.line_key(pair_line[p][2*j]);
      key_second = cfg.line_key(pair_line[p][2*j+1]);
      if (!pds_word_at.exists(key_first) || !pds_word_at.exists(key_second)) continue;
      pairs++;
      if (pds_word_at[key_second] < pds_word_at[key_first]) reversed++;
    end

  // Bursts of every shape over shared lines, R and B held back
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = (base + 64'h800) << 6;
    master[p].addr_hi = (base + 64'h800 + 64) << 6;
    master[p].id_count = 3;
    master[p].pct_long = 10;
    master[p].pct_partial_strb = 40;
  end
  backpressure(10, 60);
  random_traffic(Edge ? 150 : 40 * NumPorts, 40);
  drain();
  read_block(base + 64'h800, 64);

  $display("phy_delay_split setting %0d (RD_LAT %0d %0d, WR_DLY %0d %0d): WRs checked per subchannel %0d %0d %0d %0d, fetches of one port by both channels in one cycle %0d, cycles with read words on both channels %0d, same-ID pairs %0d with the second word first %0d",
           setting, cfg.rd_lat, cfg.rd_lat1, cfg.wr_dly, cfg.wr_dly1,
           pds_parity_count[0] - parity_before[0], pds_parity_count[1] - parity_before[1],
           pds_parity_count[2] - parity_before[2], pds_parity_count[3] - parity_before[3],
           pds_fetch_meet - meet_before, pds_both_words - both_before, pairs, reversed);
  for (int s = 0; s < int'(NumSc); s++)
    check(pds_parity_count[s] - parity_before[s] >= own_lines * NumPorts / NumSc / 2, $sformatf(
          "scenario not reached: setting %0d, %0d WRs of own lines checked on s%0d", setting,
          pds_parity_count[s] - parity_before[s], s));
  check(pairs == 4 * NumPorts, $sformatf("setting %0d: %0d of %0d same-ID pairs seen on the PHY",
                                         setting, pairs, 4 * NumPorts));
  if (Channels > 1) begin
    check(pds_fetch_meet > meet_before, $sformatf(
          "scenario not reached: setting %0d, no port fetched by both channels in one cycle",
          setting));
    check(pds_both_words > both_before, $sformatf(
          "scenario not reached: setting %0d, no cycle with read words on both channels", setting));
    if (cfg.rd_lat > cfg.rd_lat1 + 3 || cfg.rd_lat1 > cfg.rd_lat + 3)
      check(reversed > 0, $sformatf(
            "scenario not reached: setting %0d, no same-ID pair whose second word came first",
            setting));
  end
endtask

task automatic test_phy_delay_split();
  pds_owner.delete();
  pds_word_at.delete();
  pds_fetch.delete();
  foreach (pds_parity_count[s]) pds_parity_count[s] = 0;
  pds_parity_seen = -1;
  pds_parity_bad = 0;
  pds_fetch_meet = 0;
  pds_both_words = 0;
  cfg.rd_lat = pds_delay[0][0];
  cfg.wr_dly = pds_delay[0][1];
  cfg.rd_lat1 = pds_delay[0][2];
  cfg.wr_dly1 = pds_delay[0][3];
  dimm_phy_delays();
  pds_rd_lat = '{cfg.rd_lat, cfg.rd_lat1};
  pds_wr_dly = '{cfg.wr_dly, cfg.wr_dly1};
  cfg.set_reference_refresh();
  bring_up();
  apb.read_expect(RegPhyDly, (cfg.rd_lat & 63) | ((cfg.wr_dly & 63) << 8), 32'h3F3F);
  if (Channels > 1)
    apb.read_expect(RegPhyDly1, (cfg.rd_lat1 & 63) | ((cfg.wr_dly1 & 63) << 8), 32'h3F3F);
  pds_on = 1'b1;
  for (int setting = 0; setting < int'(PdsSettings); setting++) pds_setting(setting);
  pds_on = 1'b0;
  check(pds_parity_bad == 0, $sformatf("%0d WRs broke the fetch rule of their port",
                                       pds_parity_bad));
endtask

// ---------------------------------------------------------------------------
// Dispatch of this file's tests
// ---------------------------------------------------------------------------

`define CMB_PROBE_TEST(name, run) `CMB_TOP_TEST(name, cycle_budget = 150_000; run)

`CMB_PROBE_TEST("read_after_b", test_read_after_b())
`CMB_PROBE_TEST("phy_delay_split", test_phy_delay_split())
