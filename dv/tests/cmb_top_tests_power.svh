// Top-level tests of power states, resets with the DIMM asleep, scrub, line check, interrupts,
// the scoreboard self-check and the protocol model cases

// ---------------------------------------------------------------------------
// Slot watch: power, refresh and write commands as the DIMM receives them
// ---------------------------------------------------------------------------

longint          pwr_now = 0;
int unsigned     pwr_count[NumSc][NumCmdCodes];
longint          pwr_last[NumSc][NumCmdCodes];
bit              pwr_asleep[NumSc];
longint          pwr_sleep_times[NumSc][$];
longint          pwr_wake_times[NumSc][$];
int unsigned     pwr_round_pos[NumSc];
logic [RowW-1:0] pwr_row[NumSc][NumBanks];
int unsigned     pwr_wr_count[longint unsigned];
int unsigned     pwr_rd_count[longint unsigned];
longint          pwr_pde_after_handshake = -1;  // shortest PDE distance from the last R or B
longint          pwr_first_arready[MaxPorts];
longint          pwr_first_awready[MaxPorts];
bit              pwr_watch_ready = 1'b0;

function bit all_asleep();
  for (int s = 0; s < NumSc; s++) if (!pwr_asleep[s]) return 1'b0;
  return 1'b1;
endfunction

function bit none_asleep();
  for (int s = 0; s < NumSc; s++) if (pwr_asleep[s]) return 1'b0;
  return 1'b1;
endfunction

function void pwr_clear_counts();
  for (int s = 0; s < NumSc; s++)
  for (int c = 0; c < NumCmdCodes; c++) begin
    pwr_count[s][c] = 0;
    pwr_last[s][c] = -1;
  end
endfunction

initial begin
  pwr_clear_counts();
  for (int s = 0; s < NumSc; s++) begin
    pwr_asleep[s] = 1'b0;
    pwr_round_pos[s] = 0;
  end
end

always @(negedge clk) begin
  pwr_now++;
  for (int s = 0; s < NumSc; s++) begin
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      slot = phy_slot[s][k];
      if (slot.valid !== 1'b1 || !rst_n) continue;
      pwr_count[s][slot.cmd]++;
      pwr_last[s][slot.cmd] = pwr_now;
      case (slot.cmd)
        CMD_ACT: pwr_row[s][{slot.bg, slot.ba}] = slot.addr;
        CMD_WR: begin
          longint unsigned key;
          key = cmb_tb_cfg::dram_key(s, slot.bg, slot.ba, pwr_row[s][{slot.bg, slot.ba}],
                                     slot.addr[10:4]);
          pwr_wr_count[key] = pwr_wr_count.exists(key) ? pwr_wr_count[key] + 1 : 1;
        end
        CMD_RD: begin
          longint unsigned key;
          key = cmb_tb_cfg::dram_key(s, slot.bg, slot.ba, pwr_row[s][{slot.bg, slot.ba}],
                                     slot.addr[10:4]);
          pwr_rd_count[key] = pwr_rd_count.exists(key) ? pwr_rd_count[key] + 1 : 1;
        end

        // Same-bank rounds go 0, 1, 2, 3, and a REFAB ends a partly done round
        CMD_REFSB: begin
          check(slot.ba == pwr_round_pos[s], $sformatf(
                "sc%0d REFSB to bank index %0d with the round at index %0d", s, slot.ba,
                pwr_round_pos[s]));
          pwr_round_pos[s] = (pwr_round_pos[s] + 1) % 4;
        end
        CMD_REFAB: pwr_round_pos[s] = 0;

        // Self-refresh only after whole rounds
        CMD_SRE, CMD_PDE: begin
          if (slot.cmd == CMD_SRE)
            check(pwr_round_pos[s] == 0, $sformatf(
                  "sc%0d SRE with a same-bank round at index %0d", s, pwr_round_pos[s]));
          // Work ends with its last R beat or B response. An AR or AW accepted after
          // the entry decision does not stop the PDE, it wakes the block.
          if (slot.cmd == CMD_PDE && sb.last_response >= 0
              && (pwr_pde_after_handshake < 0 || pwr_now - sb.last_response < pwr_pde_after_handshake))
            pwr_pde_after_handshake = pwr_now - sb.last_response;
          if (!pwr_asleep[s]) pwr_sleep_times[s].push_back(pwr_now);
          pwr_asleep[s] = 1'b1;
        end
        CMD_SRX, CMD_PDX: begin
          if (pwr_asleep[s]) pwr_wake_times[s].push_back(pwr_now);
          pwr_asleep[s] = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // First cycle in which each port is ready after traffic was enabled
  if (pwr_watch_ready)
    for (int p = 0; p < int'(NumPorts); p++) begin
      if (pwr_first_arready[p] < 0 && master[p].s_arready) pwr_first_arready[p] = pwr_now;
      if (pwr_first_awready[p] < 0 && master[p].s_awready) pwr_first_awready[p] = pwr_now;
    end
end

// Whether subchannel s slept at a handshake, and the exit that ended that sleep (-1 if none)
function bit pwr_asleep_at(int s, longint handshake, output longint exit_time);
  exit_time = -1;
  foreach (pwr_sleep_times[s][i]) begin
    if (pwr_sleep_times[s][i] >= handshake) break;
    if (i < pwr_wake_times[s].size() && pwr_wake_times[s][i] < handshake) continue;
    if (i < pwr_wake_times[s].size()) exit_time = pwr_wake_times[s][i];
    return 1'b1;
  end
  return 1'b0;
endfunction

// ---------------------------------------------------------------------------
// Register helpers
// ---------------------------------------------------------------------------

localparam int unsigned PowerActive = 0;
localparam int unsigned PowerDown = 1;
localparam int unsigned PowerSelfRefresh = 2;
localparam int unsigned SrEnter = 1;
localparam int unsigned SrExit = 2;

task automatic read_status(output int unsigned power, output bit pending,
                           output int unsigned debt0, output int unsigned debt1);
  int unsigned st;
  apb.read(RegStatus, st);
  power = st[17:16];
  pending = st[18];
  debt0 = st[11:8];
  debt1 = st[15:12];
endtask

// Self-refresh counts as reached once SR_PENDING has cleared, because POWER reads 2 from
// the PREA of the entry but SR_PENDING clears only when SRE is handed on
task automatic wait_power(int unsigned state, int unsigned max_polls = 3000);
  int unsigned power;
  int unsigned debt0;
  int unsigned debt1;
  bit pending;
  for (int i = 0; i < int'(max_polls); i++) begin
    read_status(power, pending, debt0, debt1);
    if (power == state && !(state == PowerSelfRefresh && pending)) return;
  end
  check(1'b0, $sformatf("STATUS.POWER never reached %0d (still %0d, SR_PENDING %0d)", state,
                        power, pending));
endtask

// A write the block must refuse: PSLVERR and no effect
task automatic expect_refused(int unsigned addr, int unsigned data);
  int unsigned rdata;
  bit slverr;
  apb.access(1'b1, addr, data, 4'hF, rdata, slverr);
  check(slverr, $sformatf("write of 0x%0h to 0x%03h was not refused", data, addr));
endtask

task automatic power_timers(int unsigned pd_idle, int unsigned sr_idle);
  apb.write(RegPdIdle, pd_idle);
  apb.write(RegSrIdle, sr_idle);
endtask

// Same-bank refresh at the fine interval, checked by the DIMM model
task automatic same_bank_refresh(int unsigned postpone);
  cfg.ref_enable = 1'b1;
  cfg.ref_postpone = postpone;
  cfg.ref_pullin = 2;
  cfg.ref_interval = 650;
  dimm_param("REFI", 650);
  dimm_param("POSTPONE", postpone);
  dimm_param("REF_SAME_BANK", 1);
  ref_same_bank_mode = 1'b1;
  apb.write(RegRefInterval, 650);
  apb.write(RegRefresh, 32'h2 | (postpone << 4) | (2 << 8));
  apb.write(RegRefresh, 32'h3 | (postpone << 4) | (2 << 8));
  dimm_param("REF_CHECK", 1);
endtask

// Random bursts over a region from every port, with random valid gaps
task automatic region_traffic(longint unsigned base, longint unsigned lines, int unsigned bursts);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = base << 6;
    master[p].addr_hi = (base + lines) << 6;
    master[p].pct_long = 2;
  end
  random_traffic(bursts, 40);
endtask

// Writes have left the queues and their data is in the DIMM model, so an injected fault
// is not overwritten by them
task automatic settle();
  apb.wait_idle();
  wait_cycles(2 * cfg.wr_dly + 8);
endtask

// Wake by one read and check the exit reached the slots within 8 cycles of its AR handshake
task automatic wake_by_read(longint unsigned line);
  cmb_axi_burst b;
  b = line_read(0, line, 8'h21);
  send(0, b);
  drain();
  for (int s = 0; s < NumSc; s++) begin
    longint exit_time;
    if (!pwr_asleep_at(s, b.addr_time, exit_time)) continue;
    check(exit_time >= 0 && exit_time - b.addr_time <= 8, $sformatf(
          "sc%0d exit at cycle %0d for the AR handshake of cycle %0d", s, exit_time,
          b.addr_time));
  end
endtask

// ---------------------------------------------------------------------------
// Power states
// ---------------------------------------------------------------------------

// Idle entry to and exit from power-down and self-refresh, under traffic with random gaps
task automatic test_power_idle();
  int unsigned pd_idle;
  int unsigned sr_idle;
  int unsigned power;
  int unsigned debt0;
  int unsigned debt1;
  bit pending;
  longint unsigned base;
  int unsigned sr_seen;
  cycle_budget = 220_000;
  cfg.set_reference_refresh();
  bring_up();
  base = 64'h3000;
  durable_block(base, 64);
  pd_idle = 40;
  sr_idle = 700;
  power_timers(pd_idle, sr_idle);
  backpressure(15, 80);
  sr_seen = 0;
  for (int round = 0; round < 24; round++) begin
    int unsigned gap;
    region_traffic(base, 64, 6 + test_rng.range(10));
    case (round % 4)
      0: gap = test_rng.range(30);
      1: gap = 60 + test_rng.range(400);
      2: gap = 900 + test_rng.range(1500);
      default: gap = test_rng.range(1200);
    endcase

    drain();
    wait_cycles(gap);
    if (gap > sr_idle + 200) begin
      read_status(power, pending, debt0, debt1);
      check(power == PowerSelfRefresh, $sformatf(
            "STATUS.POWER %0d after %0d idle cycles with SR_IDLE %0d", power, gap, sr_idle));
      sr_seen++;
    end

    // Work arriving in the middle of a gap wakes the DRAM
    if (round % 3 == 2) wake_by_read(base + round);
  end
  drain();
  read_block(base, 64);
  for (int s = 0; s < NumSc; s++)
  check(pwr_count[s][CMD_PDE] >= 4 && pwr_count[s][CMD_PDX] >= 4 && pwr_count[s][CMD_SRE] >= 2
        && pwr_count[s][CMD_SRX] >= 2, $sformatf(
        "sc%0d saw %0d PDE, %0d PDX, %0d SRE, %0d SRX", s, pwr_count[s][CMD_PDE],
        pwr_count[s][CMD_PDX], pwr_count[s][CMD_SRE], pwr_count[s][CMD_SRX]));
  check(pwr_pde_after_handshake >= pd_idle, $sformatf(
        "PDE %0d cycles after the last R or B handshake, PD_IDLE %0d", pwr_pde_after_handshake,
        pd_idle));
  check(sr_seen > 0, "no gap long enough for self-refresh");
  $display("power_idle: PDE %0d, SRE %0d on sc0, shortest PDE after an R or B handshake %0d cycles",
           pwr_count[0][CMD_PDE], pwr_count[0][CMD_SRE], pwr_pde_after_handshake);
endtask

// A random line of the region moved to sc0, at a random row of a random bank
function longint unsigned sc0_line(longint unsigned base, longint unsigned lines);
  cmb_dram_addr_t a;
  a = cfg.map_line(base + {test_rng.next(), test_rng.next()} % lines);
  return cfg.line_of(0, a.bg, a.ba, a.row, a.col);
endfunction

// Line reads and writes to sc0 from every port until traffic_stop
task automatic sc0_traffic(longint unsigned base, longint unsigned lines);
  while (!traffic_stop) begin
    for (int p = 0; p < int'(NumPorts); p++) begin
      if (master[p].ar_q.size() < 2)
        send(p, line_read(p, sc0_line(base, lines), 8'(test_rng.range(7))));
      if (master[p].aw_q.size() < 2)
        send(p, line_write(p, sc0_line(base, lines), 8'(test_rng.range(7))));
    end
    @(posedge clk);
  end
endtask

// Self-refresh requested while the debt is at its limit and a same-bank round is half done
task automatic test_power_sr_debt();
  int unsigned power;
  int unsigned debt0;
  int unsigned debt1;
  bit pending;
  bit reached;
  longint start;
  longint unsigned base;
  cycle_budget = 120_000;
  bring_up();
  same_bank_refresh(2);
  base = 64'h1_0000;

  // Below its limit a refresh goes out whenever no queued request needs its banks, so
  // random bursts over both subchannels can pay sc0's rounds early and keep its debt short
  // of the limit. Every port therefore sends line misses to sc0 alone, which keep its queues
  // full and hold each round back until the debt is urgent.
  fork
    sc0_traffic(base, 64'h2_0000);
  join_none

  // An urgent round on sc0 half done: two REFSB placed and the debt still at its limit.
  // STATUS is read in every cycle the round stands at index 2, and the index is seen
  // unchanged after the read, so the debt read belongs to that half of the round.
  reached = 1'b0;
  start = cycle;
  while (!reached && cycle - start < 40000) begin
    @(posedge clk);
    if (pwr_round_pos[0] != 2) continue;
    read_status(power, pending, debt0, debt1);
    reached = debt0 == 2 && pwr_round_pos[0] == 2;
  end
  check(reached && debt0 == 2 && pwr_round_pos[0] != 0,
        "scenario not reached: no urgent round half done");
  apb.write(RegPowerCmd, SrEnter);
  $display("SR_ENTER at cycle %0d with sc0 debt %0d and its round at index %0d", cycle, debt0,
           pwr_round_pos[0]);
  read_status(power, pending, debt0, debt1);
  check(pending && power == PowerActive, $sformatf(
        "SR_ENTER under traffic: POWER %0d SR_PENDING %0d", power, pending));
  wait_cycles(2000);
  traffic_stop = 1'b1;
  wait fork;
  traffic_stop = 1'b0;
  drain();

  // Entry once the block is idle, the debt below its limit and no round open
  wait_power(PowerSelfRefresh);
  read_status(power, pending, debt0, debt1);
  check(debt0 < 2 && debt1 < 2, $sformatf("in self-refresh with debts %0d %0d", debt0, debt1));
  wait_cycles(3 * 650 + 100);
  read_status(power, pending, debt0, debt1);
  check(power == PowerSelfRefresh && debt0 < 2 && debt1 < 2, $sformatf(
        "debt moved in self-refresh: POWER %0d debts %0d %0d", power, debt0, debt1));
  apb.write(RegPowerCmd, SrExit);
  wait_power(PowerActive);

  // Traffic after the exit, with the interval running on
  region_traffic(base, 64'h2_0000, Edge ? 150 : 300);
  drain();
  wait_cycles(3 * 650);
  for (int s = 0; s < NumSc; s++)
  check(pwr_count[s][CMD_SRE] == 1 && pwr_count[s][CMD_SRX] == 1, $sformatf(
        "sc%0d saw %0d SRE and %0d SRX", s, pwr_count[s][CMD_SRE], pwr_count[s][CMD_SRX]));
endtask

// Self-refresh by register command: pending under traffic, entry, wake by work, refused
// writes, and a timing register changed in self-refresh
task automatic test_power_sr_command();
  int unsigned power;
  int unsigned debt0;
  int unsigned debt1;
  bit pending;
  longint unsigned base;
  cmb_list_op_t list[$];
  int unsigned st;
  cycle_budget = 100_000;
  cfg.set_reference_refresh();
  bring_up();
  base = 64'h5000;
  durable_block(base, 32);

  // Nothing pending yet
  expect_refused(RegPowerCmd, SrExit);
  expect_refused(RegPowerCmd, SrEnter | SrExit);
  apb.write(RegPowerCmd, 0);

  // Pending while traffic runs, entered once it drains
  fork
    region_traffic(base, 32, Edge ? 60 : 120);
  join_none
  wait_cycles(100);
  apb.write(RegPowerCmd, SrEnter);
  read_status(power, pending, debt0, debt1);
  check(pending, "SR_PENDING not set by SR_ENTER under traffic");
  wait fork;
  drain();
  wait_power(PowerSelfRefresh);

  // SR_PENDING clears when SRE is handed on, and the packer places it tRP after the PREA
  for (int i = 0; i < 64 && !all_asleep(); i++) @(posedge clk);
  for (int s = 0; s < NumSc; s++) begin
    check(pwr_asleep[s] && pwr_last[s][CMD_SRE] > pwr_last[s][CMD_PREA] && pwr_last[s][CMD_PREA] > 0,
          $sformatf("sc%0d: no PREA then SRE before POWER read 2", s));
  end

  // Refused while in self-refresh, and a second SR_ENTER has no effect
  expect_refused(RegListCtrl, 1);
  apb.read(RegStatus, st);
  check(!st[0], "the list started in self-refresh");
  apb.write(RegPowerCmd, SrEnter);
  wait_cycles(2 * 1300);
  check(pwr_count[0][CMD_SRE] == 1 && pwr_count[0][CMD_SRX] == 0, "self-refresh left without work");

  // Exit by command
  apb.write(RegPowerCmd, SrExit);
  wait_power(PowerActive);
  check(none_asleep(), "SRX not seen after SR_EXIT");
  region_traffic(base, 32, 40);
  drain();

  // Enter again and wake by a read
  apb.write(RegPowerCmd, SrEnter);
  wait_power(PowerSelfRefresh);
  wait_cycles(500);
  wake_by_read(base + 3);
  wait_power(PowerActive);

  // SR_ENTER while the list runs is refused
  list.delete();
  list.push_back(cmb_apb_driver::op(0, 0, 400));
  list.push_back(cmb_apb_driver::op(ListOpEnd, 0, 0));
  apb.load_list(list);
  apb.start_list(1'b0);
  expect_refused(RegPowerCmd, SrEnter);
  apb.wait_list_done();
  read_status(power, pending, debt0, debt1);
  check(!pending && power == PowerActive, "refused SR_ENTER left a request");

  // Timing change in self-refresh, the way the specification gives it
  apb.write(RegCtrl, 0);
  apb.wait_idle();
  apb.write(RegPowerCmd, SrEnter);
  wait_power(PowerSelfRefresh);
  cfg.tim[11] = 24;
  apb.write(RegTimBase + 4 * 11, cfg.tim[11]);
  dimm_param("tRTP", cfg.tim[11]);
  apb.write(RegPowerCmd, SrExit);
  wait_power(PowerActive);
  apb.write(RegCtrl, 1);
  region_traffic(base, 32, 60);
  drain();
  read_block(base, 32);
endtask

// ---------------------------------------------------------------------------
// Resets and the DIMM's power states
// ---------------------------------------------------------------------------

// Held read and write on every port across the recovery; they must go through in the
// first cycle the ports are ready
task automatic recover_with_held_access(longint unsigned base);
  cmb_axi_burst reads[MaxPorts];
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].first_ar = -1;
    master[p].first_aw = -1;
    reads[p] = line_read(p, base + p, 8'h1);
    send(p, reads[p]);
    send(p, line_write(p, base + 16 + p, 8'h2));
    pwr_first_arready[p] = -1;
    pwr_first_awready[p] = -1;
  end
  pwr_watch_ready = 1'b1;
  recover();
  drain();
  pwr_watch_ready = 1'b0;
  for (int p = 0; p < int'(NumPorts); p++)
  check(master[p].first_ar >= 0 && master[p].first_ar == pwr_first_arready[p]
        && master[p].first_aw == pwr_first_awready[p], $sformatf(
        "p%0d held AR accepted at %0d (ready from %0d), AW at %0d (ready from %0d)", p,
        master[p].first_ar, pwr_first_arready[p], master[p].first_aw, pwr_first_awready[p]));
endtask

// The command list puts the DIMM into power-down or self-refresh and holds the
// schedulers, and the controller is reset while the DIMM is asleep
task automatic reset_while_asleep(bit self_refresh);
  cmb_list_op_t list[$];
  longint unsigned base;
  int unsigned waited;
  cfg.set_reference_refresh();
  bring_up();
  base = 64'h6000;
  durable_block(base, 48);
  region_traffic(base, 48, Edge ? 60 : 120);
  drain();
  apb.wait_idle();

  list.delete();
  list.push_back(cmb_apb_driver::op(CMD_PREA, cmb_apb_driver::AllSc, (cfg.tim[1] + 7) / 8 + 1));
  list.push_back(cmb_apb_driver::op(self_refresh ? CMD_SRE : CMD_PDE, cmb_apb_driver::AllSc, 4000));
  list.push_back(cmb_apb_driver::op(ListOpEnd, 0, 0));
  apb.load_list(list);
  apb.start_list(1'b0);
  waited = 0;
  while (!all_asleep() && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(all_asleep(), "the DIMM never went to sleep");
  wait_cycles(200 + test_rng.range(100));

  // The device may owe up to M = 4 refreshes across a controller reset
  dimm_param("POSTPONE", 4);
  controller_reset(5);
  recover_with_held_access(base);
  for (int s = 0; s < NumSc; s++)
  check(!pwr_asleep[s], $sformatf("sc%0d still asleep after the recovery list", s));
  region_traffic(base, 48, Edge ? 80 : 160);
  drain();
  read_block(base, 48);
endtask

task automatic test_reset_in_power_down();
  reset_while_asleep(1'b0);
endtask

task automatic test_reset_in_self_refresh();
  reset_while_asleep(1'b1);
endtask

// The customer's corner case: reset in mid-burst, then self-refresh entry and exit
task automatic test_reset_sr_exit();
  longint unsigned base;
  cmb_axi_burst wb;
  int unsigned waited;
  cycle_budget = 100_000;
  cfg.set_reference_refresh();
  bring_up();
  base = 64'h9000;
  durable_block(base, 256);

  wb = master[0].make(1'b1, base << 6, 256, 5, BURST_INCR, 8'h5);
  master[0].w_gap_pct = 30;
  send(0, wb);
  send(NumPorts - 1, master[NumPorts-1].make(1'b0, (base + 128) << 6, 256, 5, BURST_INCR, 8'h6));
  waited = 0;
  while (wb.w_sent < 90 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(wb.w_sent >= 90 && wb.w_sent < 256, $sformatf("reset not mid-burst (%0d W beats)",
                                                      wb.w_sent));
  dimm_param("POSTPONE", 4);
  controller_reset(3);
  recover();
  master[0].w_gap_pct = 0;

  // Self-refresh by command once the recovery is done, held over two intervals
  apb.write(RegPowerCmd, SrEnter);
  wait_power(PowerSelfRefresh);
  wait_cycles(2 * cfg.ref_interval + test_rng.range(300));

  // Exit by work: the read wakes the DRAM
  wake_by_read(base + 7);
  wait_power(PowerActive);
  read_block(base, 256);
  for (int s = 0; s < NumSc; s++)
  check(pwr_count[s][CMD_SRE] == 1 && pwr_count[s][CMD_SRX] >= 2, $sformatf(
        "sc%0d saw %0d SRE and %0d SRX (recovery list included)", s, pwr_count[s][CMD_SRE],
        pwr_count[s][CMD_SRX]));
endtask

// ---------------------------------------------------------------------------
// Patrol scrub
// ---------------------------------------------------------------------------

task automatic scrub_wait_passes(int unsigned passes, int unsigned max_polls = 20000);
  int unsigned start;
  int unsigned now_pass;
  apb.read(RegScrubPass, start);
  for (int i = 0; i < int'(max_polls); i++) begin
    apb.read(RegScrubPass, now_pass);
    if (((now_pass - start) & 16'hFFFF) >= passes) return;
  end
  check(1'b0, $sformatf("scrub made %0d of %0d passes", (now_pass - start) & 16'hFFFF, passes));
endtask

// Stop the scrubber and wait until its last read has been decoded and counted
task automatic scrub_stop();
  apb.write(RegScrubCtrl, 2 << 16);
  settle();
  wait_cycles(cfg.rd_lat + 16);
endtask

// RDs of the given lines seen on the slots so far
function int unsigned phy_reads_of(longint unsigned lines[$]);
  int unsigned n;
  n = 0;
  foreach (lines[i])
  if (pwr_rd_count.exists(cfg.line_key(lines[i]))) n += pwr_rd_count[cfg.line_key(lines[i])];
  return n;
endfunction

// A scrub's read of an uncorrectable line is counted like a port read, so over a window with
// no writes to the bad lines the counter must rise by the port reads the reference model
// answers SLVERR plus the scrub reads, which are the RDs of those lines beyond the port reads
task automatic check_uncorr_count(longint unsigned bad[$], int unsigned rd_before,
                                  int unsigned port_before, int unsigned count_before,
                                  int unsigned count_after, int unsigned min_scrub_reads,
                                  string what);
  int unsigned port_reads;
  int unsigned scrub_reads;
  int unsigned phy_reads;
  port_reads = sb.n_bad_lines_expected - port_before;
  phy_reads = phy_reads_of(bad) - rd_before;
  check(phy_reads >= port_reads, $sformatf(
        "%s: %0d RDs of the uncorrectable lines for %0d port reads of them", what, phy_reads,
        port_reads));
  scrub_reads = phy_reads - port_reads;
  check(scrub_reads >= min_scrub_reads, $sformatf(
        "%s: %0d scrub reads of the uncorrectable lines, expected at least %0d", what,
        scrub_reads, min_scrub_reads));
  check(count_after - count_before == port_reads + scrub_reads, $sformatf(
        "%s: %0d uncorrectable reads counted, expected %0d port and %0d scrub reads", what,
        count_after - count_before, port_reads, scrub_reads));
  $display("%s: %0d uncorrectable reads counted, %0d by ports and %0d by the scrub", what,
           count_after - count_before, port_reads, scrub_reads);
endtask

// Injected faults over a small capacity: corrected lines are rewritten and read clean,
// uncorrectable lines are logged, left as they are and still return SLVERR, and a scrub
// never overwrites a port's newer write
task automatic test_scrub();
  longint unsigned cap;
  longint unsigned lines[$];
  longint unsigned bad[$];
  logic [639:0] bad_word[2];
  int unsigned status;
  int unsigned irq_status;
  int unsigned counts_before[4];
  int unsigned counts[4];
  int unsigned wr_before;
  int unsigned rd_before;
  int unsigned port_before;
  int unsigned log0;
  int unsigned log1;
  bit overflow;
  longint unsigned key;
  cmb_dram_addr_t a;
  cycle_budget = 150_000;
  cap = 64;
  cfg.capacity = cap;
  sb.mem.capacity = cap;
  cfg.set_reference_refresh();
  bring_up();
  for (int i = 0; i < int'(cap); i++) lines.push_back(i);
  durable_block(0, cap);
  settle();
  apb.write(RegErrStatus, 32'hF);
  apb.write(RegIrqStatus, 32'h3F);

  // Single symbols in eight lines, two symbols of one codeword in two more
  for (int i = 0; i < 8; i++) inject_symbol(lines[3+7*i], i, (i + 2) % 10, 8'(8'h21 + i));
  inject_symbol(lines[5], 1, 2, 8'h3C);
  inject_symbol(lines[5], 1, 6, 8'h81);
  inject_symbol(lines[40], 6, 0, 8'h11);
  inject_symbol(lines[40], 6, 9, 8'h42);
  sb.mem.line_bad[lines[5]] = 1'b1;
  sb.mem.line_bad[lines[40]] = 1'b1;
  bad = {lines[5], lines[40]};
  bad_word[0] = peek(lines[5]);
  bad_word[1] = peek(lines[40]);
  err_counts(status, counts_before);
  rd_before = phy_reads_of(bad);
  port_before = sb.n_bad_lines_expected;

  // Two passes with no port traffic
  apb.write(RegScrubCtrl, (2 << 16) | 1);
  scrub_wait_passes(2);
  scrub_stop();
  err_counts(status, counts);
  check(counts[0] - counts_before[0] == 8, $sformatf(
        "scrub counted %0d corrected lines over two passes, expected 8",
        counts[0] - counts_before[0]));
  check_uncorr_count(bad, rd_before, port_before, counts_before[1], counts[1], 4, "two passes");
  apb.read(RegIrqStatus, irq_status);
  check(irq_status[1] && status[1], $sformatf(
        "scrub reads of uncorrectable lines left IRQ_STATUS 0x%0h and ERR_STATUS 0x%0h",
        irq_status, status));
  for (int i = 0; i < 8; i++)
  check(count_class(peek(lines[3+7*i]), CW_CLEAN) == 8, $sformatf(
        "line %0d not rewritten clean by the scrub", lines[3+7*i]));
  check(peek(lines[5]) == bad_word[0] && peek(lines[40]) == bad_word[1],
        "scrub changed an uncorrectable line");

  // Read back: the rewritten lines read clean, the bad ones still SLVERR
  err_counts(status, counts_before);
  rd_before = phy_reads_of(bad);
  port_before = sb.n_bad_lines_expected;
  read_block(0, cap);
  settle();
  err_counts(status, counts);
  check(counts[0] == counts_before[0], "a scrubbed line still reads corrected");
  check(sb.n_bad_lines_expected - port_before == 2, $sformatf(
        "read-back made %0d port reads of uncorrectable lines, expected 2",
        sb.n_bad_lines_expected - port_before));
  check_uncorr_count(bad, rd_before, port_before, counts_before[1], counts[1], 0, "read-back");

  // One uncorrectable line left: one pass logs it as the first event, with its interrupt
  send(0, line_write(0, lines[5], 8'h7));
  drain();
  settle();
  bad = {lines[40]};
  apb.write(RegErrStatus, 32'hF);
  apb.write(RegIrqStatus, 32'h3F);
  apb.write(RegErrLog0, 0);
  err_counts(status, counts_before);
  rd_before = phy_reads_of(bad);
  port_before = sb.n_bad_lines_expected;
  apb.write(RegScrubCtrl, (2 << 16) | 1);
  scrub_wait_passes(2);
  scrub_stop();
  err_counts(status, counts);
  check(counts[0] == counts_before[0] && counts[2] == counts_before[2], $sformatf(
        "one bad line: %0d corrected and %0d poisoned reads counted, expected none",
        counts[0] - counts_before[0], counts[2] - counts_before[2]));
  check_uncorr_count(bad, rd_before, port_before, counts_before[1], counts[1], 2, "one bad line");

  // Every later event finds the log full, so OVERFLOW is set
  a = cfg.map_line(lines[40]);
  apb.read(RegErrLog0, log0);
  apb.read(RegErrLog1, log1);
  apb.read(RegIrqStatus, irq_status);
  overflow = counts[1] - counts_before[1] > 1;
  check(log0 == (32'h9000_0000 | (32'(overflow) << 30) | (a.sc << 24)
                 | (a.bg << 10) | (a.ba << 8) | a.col), $sformatf(
        "ERR_LOG0 0x%08h after %0d scrubs of the uncorrectable line on sc%0d bg%0d ba%0d col %0d",
        log0, counts[1] - counts_before[1], a.sc, a.bg, a.ba, a.col));
  check(log1 == a.row, $sformatf("ERR_LOG1 0x%08h, expected row 0x%0h", log1, a.row));
  check(status == 32'h2 && irq_status[3:0] == 4'h2, $sformatf(
        "one bad line: ERR_STATUS 0x%0h and IRQ_STATUS 0x%0h, expected the uncorrectable bit alone",
        status, irq_status));
  dimm_clear_faults();
  sb.mem.line_bad.delete();
  durable_block(0, cap);

  // Scrub dropped on a clean line while a write to it is swept around the drop
  key = cfg.line_key(lines[9]);
  wr_before = pwr_wr_count.exists(key) ? pwr_wr_count[key] : 0;
  apb.write(RegScrubCtrl, (2 << 16) | 1);
  for (int gap = 0; gap < 24; gap++) begin
    send(gap % NumPorts, line_write(gap % NumPorts, lines[9], 8'(gap)));
    drain();
    wait_cycles(gap);
  end
  send(0, line_read(0, lines[9], 8'h3));
  drain();
  check(pwr_wr_count[key] - wr_before == 24, $sformatf(
        "24 writes of line 9 with scrub on gave %0d WR on the PHY", pwr_wr_count[key] - wr_before));

  // Ports write and read the lines while every scrub rewrites its line (server: a failed
  // device is corrected everywhere; edge: scrubs of clean lines are dropped)
  if (!Edge) inject_device(0, 4, 8'h96, 1'b1);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].hot_line = lines;
    master[p].pct_hot = 70;
    master[p].pct_partial_strb = 40;
    master[p].id_count = 4;
  end
  backpressure(20, 70);
  region_traffic(0, cap, Edge ? 400 : 700);
  drain();
  read_block(0, cap);
  apb.write(RegScrubCtrl, 2 << 16);
  if (!Edge) inject_device(0, 4, 8'h00, 1'b0);
endtask

// ---------------------------------------------------------------------------
// Line check and interrupts
// ---------------------------------------------------------------------------

// Corrections at one position stay corrected; at different positions the server build
// reports the line uncorrectable, and the edge build corrects each codeword on its own
task automatic test_chipkill_line();
  longint unsigned line[4];
  int unsigned status;
  int unsigned counts_old[4];
  int unsigned after_counts[4];
  int unsigned log0;
  cfg.set_reference_refresh();
  bring_up();
  for (int i = 0; i < 4; i++) line[i] = cfg.line_of(i % 2, 2 + i, i, 17'h140 + i, 20 + i);
  for (int i = 0; i < 4; i++) send(0, line_write(0, line[i]));
  drain();
  settle();

  // Codewords 0 and 5 corrected at position 4 (device 2)
  apb.write(RegErrStatus, 32'hF);
  apb.write(RegErrLog0, 0);
  err_counts(status, counts_old);
  inject_symbol(line[0], 0, 4, 8'h5A);
  inject_symbol(line[0], 5, 4, 8'h0F);
  send(0, line_read(0, line[0], 8'h1));
  drain();
  err_counts(status, after_counts);
  apb.read(RegErrLog0, log0);
  check(after_counts[0] == counts_old[0] + 1 && after_counts[1] == counts_old[1], $sformatf(
        "one position: corrected %0d, uncorrectable %0d", after_counts[0] - counts_old[0],
        after_counts[1] - counts_old[1]));
  check(log0[31] && log0[29:28] == 0 && log0[19:16] == 2, $sformatf(
        "one position: ERR_LOG0 0x%08h, expected a corrected event of device 2", log0));

  // Codeword 0 at position 4 and codeword 5 at position 7
  apb.write(RegErrLog0, 0);
  err_counts(status, counts_old);
  inject_symbol(line[1], 0, 4, 8'h5A);
  inject_symbol(line[1], 5, 7, 8'h0F);
  if (!Edge) sb.mem.line_bad[line[1]] = 1'b1;
  send(0, line_read(0, line[1], 8'h2));
  drain();
  err_counts(status, after_counts);
  apb.read(RegErrLog0, log0);
  if (!Edge) begin
    check(after_counts[1] == counts_old[1] + 1 && after_counts[0] == counts_old[0], $sformatf(
          "two positions: corrected %0d, uncorrectable %0d, expected 0 and 1",
          after_counts[0] - counts_old[0], after_counts[1] - counts_old[1]));
    check(log0[31] && log0[29:28] == 1, $sformatf(
          "two positions: ERR_LOG0 0x%08h, expected an uncorrectable event", log0));
  end else begin
    check(after_counts[0] == counts_old[0] + 1 && after_counts[1] == counts_old[1], $sformatf(
          "edge, two positions: corrected %0d, uncorrectable %0d, expected 1 and 0",
          after_counts[0] - counts_old[0], after_counts[1] - counts_old[1]));
    check(log0[31] && log0[29:28] == 0 && log0[19:16] == 2, $sformatf(
          "edge, two positions: ERR_LOG0 0x%08h, expected device 2 of codeword 0", log0));
  end

  // Every codeword at one position: one failed device in the server build
  err_counts(status, counts_old);
  for (int k = 0; k < 8; k++) inject_symbol(line[2], k, 9, 8'(8'h10 + k));
  send(0, line_read(0, line[2], 8'h3));
  drain();
  err_counts(status, after_counts);
  check(after_counts[0] == counts_old[0] + 1 && after_counts[1] == counts_old[1],
        "eight codewords at one position not corrected");

  // Three codewords, two at one position and one elsewhere
  err_counts(status, counts_old);
  inject_symbol(line[3], 1, 3, 8'h77);
  inject_symbol(line[3], 2, 3, 8'h01);
  inject_symbol(line[3], 7, 0, 8'hE0);
  if (!Edge) sb.mem.line_bad[line[3]] = 1'b1;
  send(0, line_read(0, line[3], 8'h4));
  drain();
  err_counts(status, after_counts);
  check(after_counts[1] == counts_old[1] + (Edge ? 0 : 1), $sformatf(
        "mixed positions: %0d uncorrectable", after_counts[1] - counts_old[1]));

  // A full write clears the stored errors
  dimm_clear_faults();
  sb.mem.line_bad.delete();
  for (int i = 0; i < 4; i++) send(0, line_read(0, line[i], 8'h5));
  drain();
endtask

// irq is the registered OR of the enabled status bits
task automatic check_irq(int unsigned expect_status, string what);
  int unsigned status;
  int unsigned enable;
  apb.read(RegIrqStatus, status);
  apb.read(RegIrqEnable, enable);
  wait_cycles(2);
  check((status & 32'h3F) == expect_status, $sformatf("%s: IRQ_STATUS 0x%02h, expected 0x%02h",
                                                       what, status, expect_status));
  check(irq === |(status & enable & 32'h3F), $sformatf(
        "%s: irq %b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", what, irq, status, enable));
endtask

// One source: raised with its enable clear, then enabled, masked and cleared
task automatic irq_cycle(int unsigned bit_index, string what);
  check_irq(1 << bit_index, what);
  check(irq === 1'b0, $sformatf("%s: irq high while disabled", what));
  apb.write(RegIrqEnable, 1 << bit_index);
  wait_cycles(2);
  check(irq === 1'b1, $sformatf("%s: irq low while enabled and set", what));
  apb.write(RegIrqEnable, 32'h3F & ~(1 << bit_index));
  wait_cycles(2);
  check(irq === 1'b0, $sformatf("%s: irq high while masked", what));
  apb.write(RegIrqEnable, 32'h3F);
  apb.write(RegIrqStatus, 1 << bit_index);
  check_irq(0, what);
  check(irq === 1'b0, $sformatf("%s: irq high after the clear", what));
  apb.write(RegIrqEnable, 0);
endtask

task automatic test_irq();
  cmb_list_op_t list[$];
  longint unsigned line;
  cfg.set_reference_refresh();
  bring_up();
  line = cfg.line_of(1, 3, 2, 17'h222, 6);
  send(0, line_write(0, line));
  drain();
  settle();
  apb.read_expect(RegIrqEnable, 0, '1);
  apb.write(RegIrqStatus, 32'h3F);
  check_irq(0, "after bring-up");

  // End of the command list
  list.delete();
  list.push_back(cmb_apb_driver::op(0, 0, 10));
  list.push_back(cmb_apb_driver::op(ListOpEnd, 0, 0));
  apb.load_list(list);
  apb.start_list(1'b0);
  apb.wait_list_done();
  irq_cycle(IrqListDone, "list done");

  // Uncorrectable read
  inject_symbol(line, 3, 2, 8'h11);
  inject_symbol(line, 3, 5, 8'h22);
  sb.mem.line_bad[line] = 1'b1;
  send(0, line_read(0, line, 8'h1));
  drain();
  irq_cycle(IrqUncorrectable, "uncorrectable");

  // A partial write onto it is poisoned, and its read raises POISON
  send(0, partial_write(0, line, 64'hFF, 8'h2));
  drain();
  settle();
  dimm_clear_faults();
  apb.write(RegIrqStatus, 32'h3F);
  send(0, line_read(0, line, 8'h3));
  drain();
  irq_cycle(IrqPoisoned, "poisoned");
  send(0, line_write(0, line, 8'h4));
  drain();
  settle();
  sb.mem.line_bad.delete();

  // Corrected errors only above the threshold
  apb.write(RegCorrThresh, 2);
  apb.write(RegErrCountCorr, 0);
  for (int i = 0; i < 3; i++) begin
    inject_symbol(line, i, 4, 8'h40);
    send(0, line_read(0, line, 8'h5));
    drain();
    dimm_clear_faults();
    if (i < 2) check_irq(0, $sformatf("corrected count %0d with threshold 2", i + 1));
  end
  irq_cycle(IrqCorrected, "corrected above threshold");

  // PHY protocol error: a read word with no RD outstanding
  // The forced valid spans one rising edge
  wait_cycles(50);
  @(negedge clk);
  force phy_rddata_valid = 2'b01;
  @(negedge clk);
  release phy_rddata_valid;
  wait_cycles(5);
  irq_cycle(IrqPhyProtocol, "PHY protocol");
  apb.write(RegErrStatus, 32'hF);

  // Refresh debt at its limit: the list holds the schedulers over an interval
  cfg.ref_postpone = 1;
  cfg.ref_pullin = 0;
  cfg.ref_interval = 300;
  apb.write(RegRefresh, 0);
  dimm_param("REF_CHECK", 0);
  dimm_param("REFI", 300);
  dimm_param("POSTPONE", 1);
  apb.program_refresh();
  dimm_param("REF_CHECK", 1);
  list.delete();
  list.push_back(cmb_apb_driver::op(0, 0, 400));
  list.push_back(cmb_apb_driver::op(ListOpEnd, 0, 0));
  apb.load_list(list);
  apb.start_list(1'b0);
  apb.wait_list_done();
  wait_cycles(150);
  apb.write(RegIrqStatus, 1 << IrqListDone);

  // With POSTPONE 1 every interval end puts the debt at the limit and sets the source again,
  // so the interval is stopped and the clear is checked once the owed refresh has been paid
  apb.write(RegRefresh, 1 << 4);
  dimm_param("REF_CHECK", 0);
  wait_debt_paid();
  irq_cycle(IrqRefDebt, "refresh debt at limit");
endtask

task automatic wait_debt_paid();
  int unsigned power;
  int unsigned debt0;
  int unsigned debt1;
  bit pending;
  for (int i = 0; i < 200; i++) begin
    read_status(power, pending, debt0, debt1);
    if (debt0 == 0 && debt1 == 0) return;
  end
  check(1'b0, $sformatf("refresh debt %0d and %0d never paid with REF_EN clear", debt0, debt1));
endtask

// ---------------------------------------------------------------------------
// Scoreboard self-check and protocol model cases
// ---------------------------------------------------------------------------

// A stale value planted in the DIMM (the first of two durable writes, with valid check
// symbols) must be caught by the scoreboard, and the line reads correctly once restored
task automatic test_sb_selfcheck();
  longint unsigned line;
  logic [639:0] first_word;
  logic [639:0] second_word;
  int unsigned errors_before;
  int unsigned caught;
  cfg.set_reference_refresh();
  bring_up();
  line = cfg.line_of(1, 5, 3, 17'h777, 12);
  send(0, line_write(0, line, 8'h1));
  drain();
  settle();
  first_word = peek(line);
  send(1 % NumPorts, line_write(1 % NumPorts, line, 8'h2));
  drain();
  settle();
  second_word = peek(line);
  check(first_word != second_word, "the two writes stored the same word");

  for (int k = 0; k < 8; k++)
  for (int j = 0; j < 10; j++) begin
    byte unsigned delta;
    delta = cmb_tb_ecc::symbol(Edge, first_word, k, j) ^ cmb_tb_ecc::symbol(Edge, second_word, k, j);
    if (delta != 0) inject_symbol(line, k, j, delta);
  end
  check(peek(line) == first_word, "planting the stale word failed");

  $display("sb_selfcheck: the next scoreboard errors are expected (stale value planted)");
  errors_before = sb.errors;
  send(0, line_read(0, line, 8'h3));
  drain();
  caught = sb.errors - errors_before;
  check(caught > 0, "the scoreboard accepted a stale read");
  sb.errors = errors_before;
  $display("sb_selfcheck: %0d scoreboard errors on the planted read, all expected", caught);

  dimm_clear_faults();
  check(peek(line) == second_word, "the planted word was not removed");
  send(0, line_read(0, line, 8'h4));
  drain();
endtask

// Directed cases of the port and pipeline Murphi models
task automatic test_model_cases();
  longint unsigned decerr_line;
  longint unsigned lines[4];
  longint unsigned key;
  int unsigned wr_before;
  cfg.set_reference_refresh();
  bring_up();
  apb.write(RegPage, 32'h0000_FFFF, 4'b0011);
  decerr_line = cfg.capacity + 64'h10;

  // Last beat meets a new link: the DECERR line's last R beat, swept around the AR
  // handshake of the next read with the same ID
  for (int offset = 0; offset < 6; offset++) begin
    longint unsigned good;
    int unsigned waited;
    good = 64'h7_0000 + 4 * offset;
    send(0, line_write(0, good));
    send(0, line_write(0, good + 1));
    drain();
    master[0].rready_pct = 0;
    send(0, line_read(0, decerr_line, 8'h1));
    waited = 0;
    while (!master[0].s_rvalid && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    master[0].rready_pct = 100;
    repeat (offset) @(posedge clk);
    send(0, line_read(0, good, 8'h1));
    wait_cycles(3);
    send(0, line_read(0, good + 1, 8'h1));
    drain();
  end

  // Same-ID reads on sc1, sc0, sc1 (a miss, then hits), and a fourth swept onto the
  // cycle the first line's last beat leaves
  lines[0] = cfg.line_of(1, 4, 1, 17'h51, 3);
  lines[1] = cfg.line_of(0, 5, 1, 17'h52, 3);
  lines[2] = cfg.line_of(1, 6, 1, 17'h53, 3);
  lines[3] = cfg.line_of(0, 7, 2, 17'h54, 3);
  foreach (lines[i]) send(0, line_write(0, lines[i]));
  drain();
  for (int delay = 0; delay < 20; delay += 2) begin
    send(0, line_read(0, cfg.line_of(1, 4, 1, 17'h60 + delay, 3), 8'h7));
    send(0, line_read(0, lines[1], 8'h7));
    send(0, line_read(0, lines[2], 8'h7));
    drain();
    send(0, line_read(0, lines[0], 8'h9));
    send(0, line_read(0, lines[1], 8'h9));
    send(0, line_read(0, lines[2], 8'h9));
    wait_cycles(delay);
    send(0, line_read(0, lines[3], 8'h9));
    drain();
  end

  // A write, then a second write or a read of its line swept across the first one's WR
  key = cfg.line_key(lines[1]);
  for (int gap = 0; gap < 30; gap++) begin
    wr_before = pwr_wr_count.exists(key) ? pwr_wr_count[key] : 0;
    send(0, line_write(0, lines[1], 8'h3));
    wait_cycles(gap);
    if (gap % 2 == 0) send(1 % NumPorts, line_write(1 % NumPorts, lines[1], 8'h3));
    else send(1 % NumPorts, line_read(1 % NumPorts, lines[1], 8'h3));
    drain();
    send(0, line_read(0, lines[1], 8'h4));
    drain();
    check(pwr_wr_count[key] - wr_before == (gap % 2 == 0 ? 2 : 1), $sformatf(
          "gap %0d: %0d WR to the line on the PHY", gap, pwr_wr_count[key] - wr_before));
  end

  // An older partial write to another row of an open bank, then partial writes to two
  // lines of the open row
  for (int rep = 0; rep < 3; rep++) begin
    longint unsigned open_a;
    longint unsigned open_b;
    longint unsigned other;
    open_a = cfg.line_of(rep % 2, 1, 3, 17'h90 + rep, 1);
    open_b = cfg.line_of(rep % 2, 1, 3, 17'h90 + rep, 2);
    other = cfg.line_of(rep % 2, 1, 3, 17'hA0 + rep, 1);
    send(0, line_read(0, open_a, 8'h1));
    drain();
    send(0, partial_write(0, other, 64'h0000_00FF_0000_FF00, 8'h2));
    send(0, partial_write(0, open_a, 64'hF000_0000_0000_000F, 8'h3));
    send(0, partial_write(0, open_b, 64'h00FF_FF00_0000_0000, 8'h4));
    drain();
    send(0, line_read(0, other, 8'h5));
    send(0, line_read(0, open_a, 8'h5));
    send(0, line_read(0, open_b, 8'h5));
    drain();
  end
endtask

// ---------------------------------------------------------------------------
// Dispatch of this file's tests
// ---------------------------------------------------------------------------

// This file's tests run with a budget of 200,000 cycles and start with cleared slot counts
`define CMB_POWER_TEST(name, run) \
  `CMB_TOP_TEST(name, cycle_budget = 200_000; pwr_clear_counts(); run)

`CMB_POWER_TEST("power_idle", test_power_idle())
`CMB_POWER_TEST("power_sr_debt", test_power_sr_debt())
`CMB_POWER_TEST("power_sr_command", test_power_sr_command())
`CMB_POWER_TEST("reset_in_power_down", test_reset_in_power_down())
`CMB_POWER_TEST("reset_in_self_refresh", test_reset_in_self_refresh())
`CMB_POWER_TEST("reset_sr_exit", test_reset_sr_exit())
`CMB_POWER_TEST("scrub", test_scrub())
`CMB_POWER_TEST("chipkill_line", test_chipkill_line())
`CMB_POWER_TEST("irq", test_irq())
`CMB_POWER_TEST("sb_selfcheck", test_sb_selfcheck())
`CMB_POWER_TEST("model_cases", test_model_cases())
