// Top-level tests of the page timeout, of PHY delay and power dwell changes, and of read batches
// under a starvation cap of one

// ---------------------------------------------------------------------------
// Slot watch
// ---------------------------------------------------------------------------

// Page timeout: the RD to one bank and the command that closes it
bit          ptw_on = 1'b0;
int unsigned ptw_sc;
int unsigned ptw_bank;
longint      ptw_rd;
bit          ptw_rd_ap;
longint      ptw_close;
int          ptw_close_cmd;
int unsigned ptw_extra;

// Page timeout after a command list: the bank's ACT and CAS, the close, and closes of other banks
bit          plt_on = 1'b0;
int unsigned plt_sc;
int unsigned plt_bank;
longint      plt_act;
longint      plt_cas;
int unsigned plt_cas_count;
longint      plt_close;
int          plt_close_cmd;
int unsigned plt_other_close;

// Write words against the WR_DLY in force when each WR was placed, per subchannel
bit          pdc_on = 1'b0;
int unsigned pdc_wr_dly[2];
longint      pdc_due[NumSc][$];
longint      pdc_wr_at[NumSc][$];
longint      pdc_last_wr[NumSc];
int unsigned pdc_words[NumSc];
int unsigned pdc_errors = 0;

class cmb_bounds_watch;

  static function void page_step(longint now);
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      bit covered;
      slot = phy_slot[ptw_sc][k];
      if (slot.valid !== 1'b1) continue;
      covered = 32'({slot.bg, slot.ba}) == ptw_bank;
      if (slot.cmd inside {CMD_PREA, CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_PDE}) covered = 1'b1;
      if (slot.cmd inside {CMD_PRESB, CMD_REFSB, CMD_RFMSB}) covered = 32'(slot.ba) == ptw_bank % 4;
      if (!covered || ptw_close >= 0) continue;
      if (slot.cmd inside {CMD_RD, CMD_WR}) begin
        if (ptw_rd < 0) begin
          ptw_rd = now;
          ptw_rd_ap = slot.ap;
        end else ptw_extra++;
      end else if (slot.cmd != CMD_ACT && ptw_rd >= 0) begin
        ptw_close = now;
        ptw_close_cmd = int'(slot.cmd);
      end
    end
  endfunction

  static function void page_list_step(longint now);
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      bit covered;
      slot = phy_slot[plt_sc][k];
      if (slot.valid !== 1'b1 || plt_close >= 0) continue;
      covered = 32'({slot.bg, slot.ba}) == plt_bank;
      if (slot.cmd inside {CMD_PREA, CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_PDE}) covered = 1'b1;
      if (slot.cmd inside {CMD_PRESB, CMD_REFSB, CMD_RFMSB}) covered = 32'(slot.ba) == plt_bank % 4;
      if (!covered) begin
        if (slot.cmd != CMD_ACT && slot.cmd != CMD_RD && slot.cmd != CMD_WR) plt_other_close++;
        continue;
      end
      case (slot.cmd)
        CMD_ACT: if (plt_act < 0) plt_act = now;
        CMD_RD, CMD_WR: begin
          plt_cas = now;
          plt_cas_count++;
        end
        default:
        if (plt_act >= 0) begin
          plt_close = now;
          plt_close_cmd = int'(slot.cmd);
        end
      endcase
    end
  endfunction

  static function void pdc_error(string msg);
    pdc_errors++;
    test_errors++;
    if (pdc_errors <= 10) $display("[%0t] WRITE WORD CHECK FAILED: %s", $time, msg);
  endfunction

  static function void write_step(longint now);
    for (int s = 0; s < NumSc; s++) begin
      for (int k = 0; k < SlotsPerCycle; k++) begin
        cmb_slot_t slot;
        slot = phy_slot[s][k];
        if (slot.valid !== 1'b1 || slot.cmd != CMD_WR) continue;
        pdc_due[s].push_back(now + longint'(pdc_wr_dly[s/2]));
        pdc_wr_at[s].push_back(now);
        pdc_last_wr[s] = now;
      end
      while (pdc_due[s].size() > 0 && pdc_due[s][0] < now) begin
        pdc_error($sformatf("sc%0d no write word in cycle %0d for the WR of cycle %0d", s,
                            pdc_due[s][0], pdc_wr_at[s][0]));
        void'(pdc_due[s].pop_front());
        void'(pdc_wr_at[s].pop_front());
      end
      if (phy_wrdata_valid[s] === 1'b1) begin
        if (pdc_due[s].size() > 0 && pdc_due[s][0] == now) begin
          void'(pdc_due[s].pop_front());
          void'(pdc_wr_at[s].pop_front());
          pdc_words[s]++;
        end else
          pdc_error($sformatf("sc%0d write word in cycle %0d, next WR word due in cycle %0d", s,
                              now, pdc_due[s].size() > 0 ? pdc_due[s][0] : -1));
      end
    end
  endfunction

endclass

always begin
  @(negedge clk);
  #0.07;
  if (ptw_on && rst_n) cmb_bounds_watch::page_step(cycle);
  if (plt_on && rst_n) cmb_bounds_watch::page_list_step(cycle);
  if (pdc_on && rst_n) cmb_bounds_watch::write_step(cycle);
end

// ---------------------------------------------------------------------------
// Page timeout
// ---------------------------------------------------------------------------

// PAGE_TIMEOUT values probed, with the edges of the window. 1 and 7 act as 8.
localparam int unsigned PtwValues = 12;
localparam int unsigned PtwValue[PtwValues] = '{8, 15, 64, 1, 7, 9, 16, 17, 31, 100, 127, 65535};

// One single-line read to a closed bank, then nothing. The bank must be closed between 7/8 and
// all of the timeout after the RD, its last command.
task automatic ptw_probe(int unsigned index, output int measured);
  int unsigned timeout;
  int unsigned acting;
  int unsigned least;
  int unsigned bg;
  int unsigned ba;
  longint unsigned line;
  longint limit;
  timeout = PtwValue[index];
  acting = (timeout < 8) ? 8 : timeout;
  least = (7 * acting + 7) / 8;
  bg = index % 8;
  ba = (index / 8 + index) % 4;
  ptw_sc = index % NumSc;
  ptw_bank = bank_of(bg, ba);
  ptw_rd = -1;
  ptw_rd_ap = 1'b0;
  ptw_close = -1;
  ptw_close_cmd = -1;
  ptw_extra = 0;
  program_page(timeout, 8);
  line = cfg.line_of(ptw_sc, bg, ba, 17'h100 + index, index % row_lines());
  ptw_on = 1'b1;
  send(0, line_read(0, line, 8'(index)));
  drain();
  limit = cycle + acting + 200;
  while (ptw_close < 0 && cycle < limit) @(posedge clk);
  ptw_on = 1'b0;
  measured = (ptw_rd >= 0 && ptw_close >= 0) ? int'(ptw_close - ptw_rd) : -1;
  $display("page timeout %0d (acts as %0d): sc%0d bg%0d ba%0d RD in cycle %0d, auto-precharge %0d, closed by command %0d in cycle %0d, %0d cycles after the RD, expected %0d to %0d",
           timeout, acting, ptw_sc, bg, ba, ptw_rd, ptw_rd_ap, ptw_close_cmd, ptw_close, measured,
           least, acting);
  check(ptw_rd >= 0, $sformatf("PAGE_TIMEOUT %0d: no RD of the read on the slots", timeout));
  check(!ptw_rd_ap, $sformatf("PAGE_TIMEOUT %0d: the lone read's RD carried auto-precharge", timeout));
  check(ptw_extra == 0, $sformatf("PAGE_TIMEOUT %0d: %0d more CAS to the bank", timeout, ptw_extra));
  check(ptw_close_cmd < 0 || ptw_close_cmd == int'(CMD_PRE), $sformatf(
        "PAGE_TIMEOUT %0d: the bank was closed by command %0d, not by a PRE", timeout,
        ptw_close_cmd));
  check(measured >= int'(least) && measured <= int'(acting), $sformatf(
        "PAGE_TIMEOUT %0d: PRE %0d cycles after the RD, expected %0d to %0d", timeout, measured,
        least, acting));
endtask

// Refresh, scrub and power-down stay off, so only the timeout can close the bank
task automatic test_page_timeout_window();
  int measured[PtwValues];
  string summary;
  bring_up();
  summary = "";
  for (int i = 0; i < int'(PtwValues); i++) begin
    ptw_probe(i, measured[i]);
    summary = {summary, $sformatf(" %0d:%0d", PtwValue[i], measured[i])};
  end
  program_page(64, 8);
  $display("page timeout, value:cycles from RD to PRE%s", summary);
endtask

// A command list opens a closed bank and may read it, and nothing else touches the bank. The
// list's last command to the bank (RD, or the ACT when the list has none) starts the timeout.
// While the list runs it holds the scheduler, which the specification names as a cause that can
// delay the PRE past the timeout, so a PRE that falls due during the list may come once the list
// has ended, within PltRelease cycles of the first STATUS read that shows LIST_DONE.
localparam int unsigned PltTimeout = 64;
localparam int unsigned PltRelease = 4;

task automatic plt_case(string name, int unsigned bg, int unsigned ba, int unsigned row,
                        int unsigned act_wait, bit read, int unsigned end_wait);
  cmb_list_op_t list[$];
  cmb_list_op_t entry;
  cmb_dram_addr_t a;
  longint unsigned line;
  longint started;
  longint done_at;
  longint last;
  longint least;
  longint latest;
  int unsigned st;
  int unsigned col;
  col = row % row_lines();
  line = cfg.line_of(0, bg, ba, row, col);
  a = cfg.map_line(line);

  // The line gets valid data first, so that the list's RD reads a clean word
  send(0, line_write(0, line, 8'h3));
  drain();
  wait_cycles(3 * PltTimeout);
  apb.wait_idle();

  plt_sc = 0;
  plt_bank = bank_of(bg, ba);
  plt_act = -1;
  plt_cas = -1;
  plt_cas_count = 0;
  plt_close = -1;
  plt_close_cmd = -1;
  plt_other_close = 0;
  list.delete();
  entry = cmb_apb_driver::op(CMD_ACT, 1, act_wait, a.row);
  entry.bg = bg;
  entry.ba = ba;
  list.push_back(entry);
  if (read) begin
    entry = cmb_apb_driver::op(CMD_RD, 1, end_wait, a.col << 4);
    entry.bg = bg;
    entry.ba = ba;
    list.push_back(entry);
  end
  list.push_back(cmb_apb_driver::op(ListOpEnd, 0, 0));
  apb.load_list(list);
  plt_on = 1'b1;
  apb.start_list(1'b0);
  started = apb.access_cycle;

  // STATUS polled back to back, so the first read with LIST_DONE bounds the list's end
  done_at = -1;
  for (int i = 0; i < 4000 && done_at < 0; i++) begin
    apb.read(RegStatus, st);
    if (st[1] && !st[0]) done_at = apb.access_cycle;
  end
  apb.list_running = 1'b0;
  while (plt_close < 0 && cycle < started + act_wait + end_wait + 20 * PltTimeout) @(posedge clk);
  plt_on = 1'b0;

  last = read ? plt_cas : plt_act;
  least = last + (7 * PltTimeout + 7) / 8;
  latest = last + PltTimeout;
  if (done_at + PltRelease > latest) latest = done_at + PltRelease;
  $display("%s: list started in cycle %0d, ACT in cycle %0d, %0d RD (last in cycle %0d), LIST_DONE read in cycle %0d, closed by command %0d in cycle %0d, %0d cycles after the bank's last command, expected cycle %0d to %0d",
           name, started, plt_act, plt_cas_count, plt_cas, done_at, plt_close_cmd, plt_close,
           plt_close - last, least, latest);
  check(done_at >= 0, $sformatf("%s: the list did not finish", name));
  check(plt_act >= 0, $sformatf("%s: no ACT of the list on the slots", name));
  check(plt_cas_count == (read ? 1 : 0), $sformatf("%s: %0d RD or WR to the bank, expected %0d",
                                                  name, plt_cas_count, read ? 1 : 0));
  check(plt_other_close == 0, $sformatf("%s: %0d closes of other banks on sc0", name,
                                        plt_other_close));
  check(plt_close >= 0, $sformatf("%s: the bank was not closed", name));
  check(plt_close_cmd == int'(CMD_PRE), $sformatf("%s: the bank was closed by command %0d, not by a PRE",
                                                 name, plt_close_cmd));
  check(plt_close >= least && plt_close <= latest, $sformatf(
        "%s: PRE in cycle %0d, %0d cycles after the bank's last command in cycle %0d, expected cycle %0d to %0d",
        name, plt_close, plt_close - last, last, least, latest));
endtask

// Refresh, scrub and power-down stay off. Case a waits inside the list between its ACT and RD,
// case b ends the list with a long wait after the ACT, and case c ends it with a short one, so
// that the list is over before the timeout is due.
task automatic test_page_timeout_list();
  bring_up();
  program_page(PltTimeout, 8);
  plt_case("page_timeout_list a", 3, 2, 17'h230, 200, 1'b1, 0);
  plt_case("page_timeout_list b", 5, 1, 17'h231, 300, 1'b0, 0);
  plt_case("page_timeout_list c", 6, 3, 17'h232, 16, 1'b0, 0);
  send(0, line_read(0, cfg.line_of(0, 3, 2, 17'h230, 17'h230 % row_lines()), 8'h4));
endtask

// ---------------------------------------------------------------------------
// PHY delays changed right after the block went idle
// ---------------------------------------------------------------------------

localparam int unsigned PdcRounds = 4;
localparam int unsigned PdcRdLat[PdcRounds] = '{24, 8, 24, 31};
localparam int unsigned PdcWrDly[PdcRounds] = '{20, 6, 20, 3};
localparam int unsigned PdcLines = 40;
localparam longint unsigned PdcBase = 64'h2_0000;

function automatic longint unsigned pdc_line(int unsigned round, int unsigned i);
  return PdcBase + 64'h100 * round + i;
endfunction

function automatic bit pdc_ports_quiet();
  for (int p = 0; p < int'(NumPorts); p++)
    if (master[p].aw_q.size() != 0 || master[p].w_q.size() != 0 || master[p].aw_cur != null
        || master[p].ar_q.size() != 0 || master[p].ar_cur != null)
      return 1'b0;
  return 1'b1;
endfunction

// Reads of the lines written in the round before and writes of new lines, from every port at
// once. The reads go first, so the block goes idle shortly after its last WR. Traffic is turned
// off once every request has been accepted, and the new delays are written at the first STATUS
// read that shows IDLE.
task automatic pdc_round(int unsigned round, output bit near);
  int unsigned old_wr_dly;
  longint changed;
  longint since_wr;
  for (int i = 0; i < int'(PdcLines); i++) begin
    send(i % NumPorts, line_read(i % NumPorts, pdc_line(round, i), 8'(i % 4)));
    send(i % NumPorts, line_write(i % NumPorts, pdc_line(round + 1, i), 8'(i % 4)));
  end
  while (!pdc_ports_quiet()) @(posedge clk);
  apb.write(RegCtrl, 0);
  apb.wait_idle();
  old_wr_dly = cfg.wr_dly;
  cfg.rd_lat = PdcRdLat[round];
  cfg.wr_dly = PdcWrDly[round];
  cfg.rd_lat1 = PdcRdLat[round];
  cfg.wr_dly1 = PdcWrDly[round];
  apb.write(RegPhyDly, cfg.rd_lat | (cfg.wr_dly << 8));
  changed = apb.access_cycle;
  if (Channels > 1) apb.write(RegPhyDly1, cfg.rd_lat1 | (cfg.wr_dly1 << 8));
  dimm_phy_delays();
  pdc_wr_dly = '{cfg.wr_dly, cfg.wr_dly1};
  since_wr = -1;
  for (int s = 0; s < NumSc; s++)
    if (pdc_last_wr[s] >= 0 && (since_wr < 0 || changed - pdc_last_wr[s] < since_wr))
      since_wr = changed - pdc_last_wr[s];
  near = since_wr >= 0 && since_wr < longint'((old_wr_dly > cfg.wr_dly) ? old_wr_dly : cfg.wr_dly);
  $display("phy delay round %0d: WR_DLY %0d to %0d and RD_LAT to %0d written in cycle %0d, %0d cycles after the last WR",
           round, old_wr_dly, cfg.wr_dly, cfg.rd_lat, changed, since_wr);
  apb.read_expect(RegPhyDly, cfg.rd_lat | (cfg.wr_dly << 8), 32'h3F3F);
  apb.write(RegCtrl, 1);
  drain();
endtask

task automatic test_phy_delay_change();
  bit round_near;
  int unsigned near;
  int unsigned words;
  cfg.set_reference_refresh();
  bring_up();
  foreach (pdc_last_wr[s]) pdc_last_wr[s] = -1;
  pdc_wr_dly = '{cfg.wr_dly, cfg.wr_dly1};
  pdc_on = 1'b1;
  backpressure(0, 100);
  for (int i = 0; i < int'(PdcLines); i++) send(i % NumPorts, line_write(i % NumPorts, pdc_line(0, i), 8'(i % 4)));
  drain();
  near = 0;
  for (int round = 0; round < int'(PdcRounds); round++) begin
    pdc_round(round, round_near);
    if (round_near) near++;
  end
  for (int i = 0; i < int'(PdcLines); i++)
    send(i % NumPorts, line_read(i % NumPorts, pdc_line(PdcRounds, i), 8'(i % 4)));
  drain();
  wait_cycles(40);
  pdc_on = 1'b0;
  words = 0;
  foreach (pdc_words[s]) words += pdc_words[s];
  $display("phy delay change: %0d write words checked, %0d of %0d changes within the longer WR_DLY of a WR",
           words, near, PdcRounds);
  check(near > 0, "scenario not reached: no delay change within the longer WR_DLY of a WR");
  check(words >= (PdcRounds + 1) * PdcLines, $sformatf("only %0d write words seen", words));
endtask

// ---------------------------------------------------------------------------
// Power dwell changed in the power state
// ---------------------------------------------------------------------------

localparam int unsigned SdcOldTck = 2;
localparam int unsigned SdcNewTck = 240;
localparam longint unsigned SdcBase = 64'h3_8000;

// Last entry command of the power state in force, over every subchannel, or -1
function automatic longint sdc_last_entry(int unsigned code);
  longint last;
  last = -1;
  for (int s = 0; s < NumSc; s++) if (pwr_last[s][code] > last) last = pwr_last[s][code];
  return last;
endfunction

// Wake by one read, then judge each exit against the last entry and the dwell it must keep.
// The exit must come within 8 cycles of the AR handshake or ceil(t / 8) + 8 cycles of the
// entry, whichever is later, and no earlier than t tCK after the entry, so at least ceil(t / 8)
// cycles after it.
function automatic string sdc_phase_name(int unsigned phase);
  case (phase)
    0: return "self-refresh under the old CSSR";
    1: return "self-refresh under the new CSSR";
    2: return "power-down under the old PD";
    default: return "power-down under the new PD";
  endcase
endfunction

// Strings stay out of the arguments of tasks that wait, as in the APB driver
task automatic sdc_wake(int unsigned phase, longint entry, int unsigned dwell_tck);
  cmb_axi_burst b;
  string what;
  longint bound;
  int unsigned count;
  count = (dwell_tck + 7) / 8;
  b = line_read(0, SdcBase + phase, 8'h40);
  send(0, b);
  drain();
  what = sdc_phase_name(phase);
  bound = b.addr_time + 8;
  if (entry + count + 8 > bound) bound = entry + count + 8;
  for (int s = 0; s < NumSc; s++) begin
    longint exit_time;
    bit asleep;
    asleep = pwr_asleep_at(s, b.addr_time, exit_time);
    $display("%s: sc%0d entry in cycle %0d, AR handshake in cycle %0d, exit in cycle %0d, dwell %0d tCK, bound %0d",
             what, s, entry, b.addr_time, exit_time, dwell_tck, bound);
    check(asleep && exit_time >= 0, $sformatf("%s: sc%0d not woken by the read of cycle %0d", what,
                                              s, b.addr_time));
    if (!asleep || exit_time < 0) continue;
    check(exit_time <= bound, $sformatf(
          "%s: sc%0d exit in cycle %0d, entry in %0d, AR handshake in %0d, dwell %0d tCK, bound %0d",
          what, s, exit_time, entry, b.addr_time, dwell_tck, bound));
    check(exit_time - entry >= longint'(count), $sformatf(
          "%s: sc%0d exit in cycle %0d, %0d cycles after the entry, dwell %0d tCK", what, s,
          exit_time, exit_time - entry, dwell_tck));
  end
endtask

// Self-refresh entered under CSSR 2, CSSR written as 240 in self-refresh, a read that wakes the
// block before 240 tCK have passed, then one more entry that must keep 240 tCK
task automatic sdc_self_refresh();
  longint entry;
  apb.write(RegCtrl, 0);
  apb.wait_idle();
  apb.write(RegPowerCmd, SrEnter);
  while (!all_asleep()) @(posedge clk);
  entry = sdc_last_entry(CMD_SRE);
  apb.write(RegPowerTim, SdcOldTck | (SdcNewTck << 16));
  $display("self-refresh: SRE in cycle %0d, CSSR %0d written in access cycle %0d", entry,
           SdcNewTck, apb.access_cycle);
  apb.write(RegCtrl, 1);
  sdc_wake(0, entry, SdcOldTck);
  wait_power(PowerActive);

  // The new value times the next entry
  dimm_param("tCSSR", SdcNewTck);
  apb.write(RegPowerCmd, SrEnter);
  while (!all_asleep()) @(posedge clk);
  sdc_wake(1, sdc_last_entry(CMD_SRE), SdcNewTck);
  wait_power(PowerActive);
endtask

// The same for power-down, which the idle timer enters with traffic enabled. Traffic is turned
// off in power-down for the write, which does not wake the block.
task automatic sdc_power_down();
  longint entry;
  program_page(16, 8);
  power_timers(64, 0);
  send(0, line_read(0, SdcBase + 5, 8'h41));
  drain();
  while (!all_asleep()) @(posedge clk);
  entry = sdc_last_entry(CMD_PDE);
  apb.write(RegCtrl, 0);
  apb.write(RegPowerTim, SdcNewTck | (SdcNewTck << 16));
  $display("power-down: PDE in cycle %0d, PD %0d written in access cycle %0d", entry, SdcNewTck,
           apb.access_cycle);
  apb.write(RegCtrl, 1);
  sdc_wake(2, entry, SdcOldTck);

  dimm_param("tPD", SdcNewTck);
  while (!all_asleep()) @(posedge clk);
  sdc_wake(3, sdc_last_entry(CMD_PDE), SdcNewTck);
  power_timers(0, 0);
endtask

// Refresh stays off, so only the read wakes the block
task automatic test_sr_dwell_change();
  bring_up();
  apb.write(RegCtrl, 0);
  apb.wait_idle();
  apb.write(RegPowerTim, SdcOldTck | (SdcOldTck << 16));
  dimm_param("tPD", SdcOldTck);
  dimm_param("tCSSR", SdcOldTck);
  apb.write(RegCtrl, 1);
  for (int i = 0; i < 8; i++) send(i % NumPorts, line_write(i % NumPorts, SdcBase + i, 8'(i)));
  drain();
  sdc_self_refresh();
  sdc_power_down();
  for (int i = 0; i < 8; i++) send(i % NumPorts, line_read(i % NumPorts, SdcBase + i, 8'(i)));
  drain();
endtask

// ---------------------------------------------------------------------------
// Read batches under a starvation cap of one
// ---------------------------------------------------------------------------

// Read batches after a capped write batch that ended at a WR after a cycle with no ready read
int unsigned rbc_turns[NumSc];
bit          rbc_open_prev[NumSc];
bit          rbc_on = 1'b0;

always begin
  @(negedge clk);
  #0.08;
  if (rbc_on && rst_n)
    for (int s = 0; s < NumSc; s++) begin
      if (rbc_open_prev[s] && !batch_rd_open[s] && batch_rd_gap[s]) rbc_turns[s]++;
      rbc_open_prev[s] = batch_rd_open[s];
    end
end

// A random line of the test's region, a hot one about a third of the time, so reads often
// meet writes to their line
localparam longint unsigned RbcBase = 64'h6_0000;

function automatic longint unsigned rbc_line();
  if (test_rng.range(99) < 30) return RbcBase + 37 * test_rng.range(15);
  return RbcBase + test_rng.range(16'h3FFF);
endfunction

cmb_axi_burst rbc_reads[MaxPorts][$];

function automatic int unsigned rbc_open_reads(int p);
  for (int i = rbc_reads[p].size() - 1; i >= 0; i--)
    if (rbc_reads[p][i].r_seen >= rbc_reads[p][i].beats) rbc_reads[p].delete(i);
  return rbc_reads[p].size();
endfunction

// Random bursts of every shape from every port at random QoS, the traffic under which a read
// batch after a capped write batch meets a cycle with no ready read and turns to writes. The
// ready-read estimate does not hold here, so nothing is judged on the slots.
task automatic rbc_random_phase();
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = RbcBase << 6;
    master[p].addr_hi = (RbcBase + 64'h4000) << 6;
    master[p].id_count = 1;
    master[p].pct_long = 0;
    master[p].pct_partial_strb = 20;
  end
  for (int c = 0; c < 6000; c++) begin
    for (int p = 0; p < int'(NumPorts); p++) begin
      if (master[p].ar_q.size() < 2) send(p, master[p].random_burst(1'b0));
      if (master[p].aw_q.size() < 2 && test_rng.range(99) < 60) send(p, master[p].random_burst(1'b1));
    end
    @(posedge clk);
  end
  drain();

  // A write's B comes when its last line is queued, before its WR, so the queues can still hold
  // lines here. The judged phase estimates the write queue level from B handshakes and WR
  // commands, so it starts once those WR have gone.
  wait_cycles(1000);
endtask

// Every subchannel has judged a read batch after a capped write batch
function automatic bit rbc_all_judged();
  for (int s = 0; s < NumSc; s++) if (batch_held[s] + batch_broken[s] == 0) return 1'b0;
  return 1'b1;
endfunction

// Reads and writes of one or two lines. The ready-read estimate of the watermark test takes a
// read as queued ReadyGrace cycles after its AR handshake. So reads win the port arbiter at QoS
// 15 over writes at QoS 0, each port keeps at most three read bursts open, which leaves room in
// the read queue, and reads with one ID. Writes are whole lines, so no merge read takes a read
// entry. The phase runs 8,000 cycles, and on up to 24,000 until every subchannel has judged a
// read batch, because how often a subchannel's write queue estimate allows a judgement depends
// on the order in which the bursts of the random phase left it.
task automatic rbc_judged_phase();
  ready_reset();
  ready_cap = 1;
  ready_wq_low = 2;
  foreach (rbc_turns[s]) begin
    rbc_turns[s] = 0;
    rbc_open_prev[s] = 1'b0;
  end
  ready_on = 1'b1;
  rbc_on = 1'b1;
  for (int c = 0; c < 24000 && !(c >= 8000 && rbc_all_judged()); c++) begin
    for (int p = 0; p < int'(NumPorts); p++) begin
      if (master[p].ar_q.size() == 0 && rbc_open_reads(p) < 3) begin
        cmb_axi_burst b;
        b = line_read(p, rbc_line(), 8'h0, 1 + test_rng.range(1));
        b.qos = 4'hF;
        send(p, b);
        ready_add_read(b);
        rbc_reads[p].push_back(b);
      end
      if (master[p].aw_q.size() < 2 && test_rng.range(99) < 20) begin
        cmb_axi_burst b;
        b = master[p].make(1'b1, rbc_line() << 6, 2 + 2 * test_rng.range(1), 5, BURST_INCR, 8'(p));
        b.qos = 4'h0;
        b.compute();
        master[p].fill_data(b, 0);
        send(p, b);
        ready_writes_new.push_back(b);
      end
    end
    @(posedge clk);
  end
  ready_on = 1'b0;
  rbc_on = 1'b0;
  drain();
endtask

// Close-page mode with STARVE_CAP 1, WQ_HIGH 4 and WQ_LOW 2, so write batches end at the cap
// again and again. The longest WR run with a read counted as ready is printed, not judged,
// because the ports do not show when a read enters its queue, and runs of STARVE_CAP + 3 WR
// were seen with the witness read possibly still outside it.
task automatic test_read_batch_cap_one();
  int unsigned turns;
  cfg.set_reference_refresh();
  bring_up();
  apb.write(RegSched, 4 | (2 << 8) | (1 << 16));
  apb.write(RegPage, 64 | (8 << 16) | (1 << 24));
  rbc_random_phase();
  rbc_judged_phase();
  turns = 0;
  for (int s = 0; s < NumSc; s++) begin
    turns += rbc_turns[s];
    $display("sc%0d: %0d write batches ended at the cap (%0d more not judged), read batches after them: %0d with at least 1 RD, %0d ended at a WR after a cycle with no ready read; longest WR run with a read counted as ready %0d",
             s, batch_capped[s], batch_level_skipped[s], batch_held[s], rbc_turns[s],
             ready_run_max[s]);
  end
  check(turns > 0, "scenario not reached: no read batch after a capped write batch turned to writes after a cycle with no ready read");
  for (int s = 0; s < NumSc; s++) begin
    check(batch_held[s] + batch_broken[s] > 0, $sformatf(
          "scenario not reached: sc%0d judged no read batch after a write batch ended at its cap", s));
    check(batch_broken[s] == 0, $sformatf(
          "sc%0d ended %0d read batches after a capped write batch with no RD while a read stayed ready",
          s, batch_broken[s]));
  end
endtask

// ---------------------------------------------------------------------------
// Dispatch of this file's tests
// ---------------------------------------------------------------------------

`define CMB_BOUNDS_TEST(name, run) `CMB_TOP_TEST(name, cycle_budget = 200_000; run)

`CMB_BOUNDS_TEST("page_timeout_window", test_page_timeout_window())
`CMB_BOUNDS_TEST("page_timeout_list", test_page_timeout_list())
`CMB_BOUNDS_TEST("phy_delay_change", test_phy_delay_change())
`CMB_BOUNDS_TEST("sr_dwell_change", test_sr_dwell_change())
`CMB_BOUNDS_TEST("read_batch_cap_one", test_read_batch_cap_one())
