// Top-level tests of the controller reset alone, the least power-state times and row hammer across a reset

// ---------------------------------------------------------------------------
// dram_reset_n watch
// ---------------------------------------------------------------------------

bit     dram_reset_watch = 1'b0;
longint dram_reset_low = 0;

always @(negedge clk) if (dram_reset_watch && dram_reset_n !== '1) dram_reset_low++;

// The slot monitor's activation counts restart as the controller's do: at 511 after a
// controller reset while the DRAM runs, and at 0 after a power-on reset. Until the first ACT
// a threshold write with BLOCK_THRESH set lowers every count above it to BLOCK_THRESH.
bit rh_clamp_pending = 1'b0;

always @(negedge clk) begin
  if (!rst_n) begin
    for (int s = 0; s < NumSc; s++)
    for (int b = 0; b < NumBanks; b++) slot_count[s][b] = (por_n && dram_reset_n[s/2] === 1'b1) ? 511 : 0;
    rh_rfm_thresh = 0;
    rh_block_thresh = 0;
    rh_ref_dec = 0;
    rh_rfm_dec = 0;
    rh_rfm_same_bank = 1'b0;
    rh_clamp_pending = 1'b1;
  end else if (rh_clamp_pending)
    for (int s = 0; s < NumSc; s++)
    for (int k = 0; k < SlotsPerCycle; k++)
    if (phy_slot[s][k].valid === 1'b1 && phy_slot[s][k].cmd == CMD_ACT) rh_clamp_pending = 1'b0;
end

function void rh_thresholds_written();
  if (!rh_clamp_pending || rh_block_thresh == 0) return;
  for (int s = 0; s < NumSc; s++)
  for (int b = 0; b < NumBanks; b++)
  if (slot_count[s][b] > rh_block_thresh) slot_count[s][b] = rh_block_thresh;
endfunction

// STATUS in the first APB access after a controller reset: the DRAM reset level kept,
// traffic off, no list, no debt, active
task automatic status_after_reset();
  int unsigned st;
  int unsigned irq_status;
  apb.read(RegStatus, st);
  check(st[2] && !st[3] && !st[1] && !st[0] && st[15:8] == 0 && st[17:16] == 0 && !st[18],
        $sformatf("STATUS 0x%08h after a controller reset", st));
  apb.read(RegIrqStatus, irq_status);
  check(irq_status == 0, $sformatf("IRQ_STATUS 0x%02h after a controller reset", irq_status));
  check(irq === 1'b0, "irq high after a controller reset");
endtask

// ---------------------------------------------------------------------------
// Controller reset alone
// ---------------------------------------------------------------------------

// Single-line reads to random rows of every bank of both subchannels, a few queued per port
bit hold_banks_stop = 1'b0;

task automatic hold_banks();
  while (!hold_banks_stop) begin
    for (int p = 0; p < int'(NumPorts); p++)
    if (master[p].ar_q.size() < 3)
      send(p, line_read(p, cfg.line_of(test_rng.range(NumSc - 1), test_rng.range(7), test_rng.range(3),
                                       17'h1000 + test_rng.range(15), test_rng.range(row_lines() - 1)),
                        8'(8 + test_rng.range(3))));
    @(posedge clk);
  end
endtask

function int least_debt();
  int least;
  least = dimm_refresh_debt(0);
  for (int s = 1; s < NumSc; s++) if (dimm_refresh_debt(s) < least) least = dimm_refresh_debt(s);
  return least;
endfunction

function int unsigned most_debt();
  int unsigned most;
  most = 0;
  for (int s = 0; s < NumSc; s++) if (dimm_max_debt_seen(s) > most) most = dimm_max_debt_seen(s);
  return most;
endfunction

function string join_sc(int values[NumSc]);
  string text;
  text = "";
  for (int s = 0; s < NumSc; s++) text = {text, s == 0 ? "" : "/", $sformatf("%0d", values[s])};
  return text;
endfunction

// rst_n alone in mid-traffic: dram_reset_n stays high, the DRAM keeps its contents and its
// own refresh debt, and held accesses go through in the first cycle the ports are ready
task automatic test_reset_ctrl_alone();
  longint unsigned base;
  int debt_at_reset[NumSc];
  int unsigned refs_at_reset[NumSc];
  int unsigned refs_after_list[NumSc];
  cfg.set_hashed_map();
  cfg.set_reference_refresh();

  // With nothing pulled in, idle time cannot pay ahead, so the debt turns positive at every
  // interval end. Reads held on every bank then keep that refresh back until the reset.
  cfg.ref_pullin = 0;
  bring_up();
  base = 64'h2800;
  durable_block(base, 64);
  dram_reset_watch = 1'b1;

  // Traffic over the durable block, and reads to every bank of both subchannels
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = base << 6;
    master[p].addr_hi = (base + 64) << 6;
  end
  backpressure(10, 80);
  hold_banks_stop = 1'b0;
  fork
    random_traffic(100000, 50);
    hold_banks();
  join_none
  wait_cycles(1200 + test_rng.range(600));

  // Land the reset while the DRAM owes a refresh on every subchannel
  for (int i = 0; i < 4000 && least_debt() < 1; i++) @(posedge clk);
  traffic_stop = 1'b1;
  hold_banks_stop = 1'b1;
  @(posedge clk);
  traffic_stop = 1'b0;
  check(sb.open_reads() + sb.open_writes() > 0, "reset did not land in mid-traffic");

  // The device may owe up to M = 4 refreshes across a controller reset
  dimm_param("POSTPONE", 4);
  for (int s = 0; s < NumSc; s++) begin
    debt_at_reset[s] = dimm_refresh_debt(s);
    refs_at_reset[s] = dimm_command_count(s, CMD_REFAB);
  end
  controller_reset(8);
  status_after_reset();
  for (int s = 0; s < NumSc; s++) begin
    check(debt_at_reset[s] >= 1, $sformatf(
          "scenario not reached: the DRAM of sc%0d owed %0d refreshes at the reset", s,
          debt_at_reset[s]));
    check(dimm_refresh_debt(s) >= debt_at_reset[s], $sformatf(
          "DRAM refresh debt of sc%0d fell across the reset, %0d to %0d", s, debt_at_reset[s],
          dimm_refresh_debt(s)));
  end

  // Recovery with a held read and write on every port
  backpressure(0, 100);
  recover_with_held_access(base + 32);
  for (int s = 0; s < NumSc; s++) begin
    refs_after_list[s] = dimm_command_count(s, CMD_REFAB) - refs_at_reset[s];
    check(refs_after_list[s] >= cfg.ref_postpone, $sformatf(
          "%0d REFAB on sc%0d since the reset, the recovery list sends %0d", refs_after_list[s], s,
          cfg.ref_postpone));
  end

  // More traffic, then every durable line read back
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = base << 6;
    master[p].addr_hi = (base + 64) << 6;
  end
  random_traffic(400, 50);
  drain();
  read_block(base, 64);
  dram_reset_watch = 1'b0;
  check(dram_reset_low == 0, $sformatf("dram_reset_n low or unknown in %0d cycles after bring-up",
                                       dram_reset_low));
  check(most_debt() <= 4, "refresh debt past the device limit across the reset");
  $display("reset_ctrl_alone: DRAM debt at reset %s, most owed %0d", join_sc(debt_at_reset),
           most_debt());
endtask

// ---------------------------------------------------------------------------
// Least time in power-down and self-refresh
// ---------------------------------------------------------------------------

localparam int unsigned MinPdTck = 240;
localparam int unsigned MinCssrTck = 255;

int unsigned exits_held = 0;
int unsigned wakes_judged = 0;

// Power-up with POWER_TIM written while nothing has run yet, so the timing lock lets it in
task automatic bring_up_power_tim();
  cmb_list_op_t list[$];
  apb.program_timing();
  apb.program_map();
  apb.write(RegPowerTim, MinPdTck | (MinCssrTck << 16));
  apb.read_expect(RegPowerTim, MinPdTck | (MinCssrTck << 16));
  dimm_param("tPD", MinPdTck);
  dimm_param("tCSSR", MinCssrTck);
  apb.init_list(list);
  apb.load_list(list);
  apb.start_list(1'b1);
  apb.wait_list_done();
  enable_refresh();
endtask

task automatic wait_asleep(int unsigned max_cycles);
  int unsigned waited;
  waited = 0;
  while (!all_asleep() && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  check(all_asleep(), $sformatf("no entry within %0d cycles", max_cycles));
endtask

// Wake by a read some cycles after the entry. The exit may not reach the slots later than
// 8 cycles after the AR handshake or ceil(t / 8) + 8 cycles after the entry, whichever is later.
// A refresh falling due can wake power-down first, and such a round is not judged.
task automatic wake_after_entry(longint unsigned line, int unsigned delay, int unsigned min_tck);
  cmb_axi_burst b;
  int unsigned count;
  count = (min_tck + 7) / 8;
  wait_cycles(delay);
  b = line_read(0, line, 8'h31);
  send(0, b);
  drain();
  for (int s = 0; s < NumSc; s++) begin
    longint exit_time;
    longint entry;
    longint bound;
    if (!pwr_asleep_at(s, b.addr_time, exit_time)) continue;
    check(exit_time >= 0, $sformatf("sc%0d never woke for the AR handshake of cycle %0d", s,
                                    b.addr_time));
    entry = -1;
    foreach (pwr_sleep_times[s][i]) if (pwr_sleep_times[s][i] < b.addr_time) entry = pwr_sleep_times[s][i];
    bound = b.addr_time + 8;
    if (entry + count + 8 > bound) bound = entry + count + 8;
    check(exit_time <= bound, $sformatf(
          "sc%0d exit at cycle %0d, entry at %0d, AR handshake at %0d, bound %0d", s, exit_time,
          entry, b.addr_time, bound));
    wakes_judged++;
    if (b.addr_time < entry + count) exits_held++;
  end
endtask

task automatic test_power_min_time();
  longint unsigned base;
  int unsigned at_start[NumSc][NumCmdCodes];
  cycle_budget = 120_000;
  cfg.set_reference_refresh();
  bring_up_power_tim();
  base = 64'h4800;
  durable_block(base, 32);
  for (int s = 0; s < NumSc; s++)
  for (int c = 0; c < NumCmdCodes; c++) at_start[s][c] = pwr_count[s][c];

  // Power-down by the idle timer, woken by reads inside and after tPD
  power_timers(40, 0);
  for (int round = 0; round < 8; round++) begin
    send(0, line_read(0, base + round, 8'h30));
    drain();
    wait_asleep(400);
    wake_after_entry(base + 8 + round, round < 4 ? round * 3 : 20 + test_rng.range(30), MinPdTck);
  end

  // Self-refresh by the idle timer, woken the same way
  power_timers(0, 200);
  for (int round = 0; round < 4; round++) begin
    send(0, line_read(0, base + round, 8'h30));
    drain();
    wait_asleep(1000);
    wake_after_entry(base + 16 + round, round < 2 ? round * 5 : 30 + test_rng.range(30),
                     MinCssrTck);
    wait_power(PowerActive);
  end

  // Self-refresh by SR_ENTER, and SR_EXIT written at once
  power_timers(0, 0);
  for (int round = 0; round < 3; round++) begin
    apb.write(RegPowerCmd, SrEnter);
    wait_asleep(1000);
    apb.write(RegPowerCmd, SrExit);
    wait_power(PowerActive);
    check(none_asleep(), "SR_EXIT left the DRAM in self-refresh");
  end

  // SR_ENTER in power-down, so power-down ends by command, then SR_EXIT at once
  power_timers(40, 0);
  for (int round = 0; round < 3; round++) begin
    send(0, line_read(0, base + round, 8'h30));
    drain();
    wait_asleep(400);
    apb.write(RegPowerCmd, SrEnter);
    wait_power(PowerSelfRefresh);
    wait_asleep(200);
    apb.write(RegPowerCmd, SrExit);
    wait_power(PowerActive);
  end
  power_timers(0, 0);

  for (int s = 0; s < NumSc; s++)
  check(pwr_count[s][CMD_PDX] - at_start[s][CMD_PDX] >= 11 && pwr_count[s][CMD_SRX] - at_start[s][CMD_SRX] >= 10,
        $sformatf("sc%0d saw %0d PDX and %0d SRX", s, pwr_count[s][CMD_PDX] - at_start[s][CMD_PDX],
                  pwr_count[s][CMD_SRX] - at_start[s][CMD_SRX]));
  check(wakes_judged >= 16 && exits_held >= 8, $sformatf(
        "%0d wake-ups judged, %0d of them inside tPD or tCSSR", wakes_judged, exits_held));
  read_block(base, 32);
  $display("power_min_time: %0d wake-ups inside the least time, tPD and tCSSR violations %0d/%0d",
           exits_held, dimm_violations_of("tPD"), dimm_violations_of("tCSSR"));
endtask

// ---------------------------------------------------------------------------
// Row hammer across a controller reset
// ---------------------------------------------------------------------------

// Serial reads alternating two rows of one bank on subchannel 0, each needing its own ACT
task automatic hammer_bank(int unsigned bg, int unsigned ba, int unsigned reads, int unsigned row);
  for (int i = 0; i < int'(reads); i++) begin
    send(0, line_read(0, cfg.line_of(0, bg, ba, row + i % 2, i % row_lines()), 8'h4));
    drain(20_000);
  end
endtask

// Row-hammer fields written with traffic still off, mirrored by the monitor and the DIMM model
task automatic write_row_hammer_fields(int unsigned rfm_thresh, int unsigned block_thresh,
                                       int unsigned ref_dec, int unsigned rfm_dec,
                                       bit rfm_same_bank);
  apb.write(RegRowHammer0, (rfm_thresh & 511) | ((block_thresh & 511) << 16) | (rfm_same_bank << 31));
  apb.write(RegRowHammer1, (ref_dec & 511) | ((rfm_dec & 511) << 16));
  rh_rfm_thresh = rfm_thresh;
  rh_block_thresh = block_thresh;
  rh_ref_dec = ref_dec;
  rh_rfm_dec = rfm_dec;
  rh_rfm_same_bank = rfm_same_bank;
  rh_thresholds_written();
  dimm_param("RH_BLOCK", block_thresh);
  dimm_param("RH_REF_DEC", ref_dec);
  dimm_param("RH_RFM_DEC", rfm_dec);
endtask

// Blocking alone up to the threshold, a controller reset with reads to the blocked bank
// queued, and hammering again with RFM on. The fields are written before the recovery list,
// with the same BLOCK_THRESH as before the reset. The small REF_DEC leaves the DRAM's count
// at 12 after the list's two REFAB, so a controller that counted from 0 again would let the
// count pass BLOCK_THRESH before its first RFM.
task automatic test_rh_reset();
  localparam int unsigned BlockThresh = 16;
  localparam int unsigned RfmThresh = 12;
  localparam int unsigned RefDec = 2;
  localparam int unsigned RfmDec = 8;
  cmb_list_op_t list[$];
  int unsigned bank;
  int unsigned acts_before;
  int unsigned acts_after;
  int unsigned rfms_before;
  int unsigned peak_before;
  int unsigned count_at_reset;
  cycle_budget = 150_000;
  mirror_row_hammer_reset();
  cfg.set_reference_refresh();
  bring_up();
  program_page(0, 8);
  bank = bank_of(3, 2);

  // RFM off, so only blocking holds the count, and serial reads until it is at the threshold
  program_row_hammer(0, BlockThresh, RefDec, 0, 1'b0);
  for (int i = 0; i < int'(2 * BlockThresh) && u_dimm0.act_count(bank) < BlockThresh; i++) begin
    send(0, line_read(0, cfg.line_of(0, 3, 2, 17'h300 + i % 2, i % row_lines()), 8'h4));
    drain(20_000);
  end
  peak_before = u_dimm0.max_act_count(bank);
  check(peak_before == BlockThresh, $sformatf(
        "scenario not reached: the DRAM's count rose to %0d before the reset, BLOCK_THRESH %0d",
        peak_before, BlockThresh));

  // Reset with reads to the blocked bank waiting in the queue
  for (int i = 0; i < 4; i++)
  send(0, line_read(0, cfg.line_of(0, 3, 2, 17'h302 + i % 2, i), 8'h5));
  wait_cycles(20);
  check(sb.open_reads() > 0, "reset did not land with reads waiting");
  count_at_reset = u_dimm0.act_count(bank);
  check(count_at_reset + RefDec >= BlockThresh, $sformatf(
        "scenario not reached: the DRAM's count was %0d at the reset", count_at_reset));
  dimm_param("POSTPONE", 4);
  controller_reset(6);

  // Recovery with the fields written first
  apb.program_timing();
  apb.program_map();
  program_page(0, 8);
  write_row_hammer_fields(RfmThresh, BlockThresh, RefDec, RfmDec, 1'b1);
  apb.recovery_list(list);
  apb.load_list(list);
  apb.start_list(1'b1);
  apb.wait_list_done();
  enable_refresh();

  acts_before = u_dimm0.total_acts(bank);
  rfms_before = u_dimm0.command_count(CMD_RFMSB);
  hammer_bank(3, 2, 2 * BlockThresh, 17'h300);
  acts_after = u_dimm0.total_acts(bank) - acts_before;
  check(acts_after >= 2 * BlockThresh, $sformatf(
        "scenario not reached: %0d ACT after the reset for %0d reads", acts_after, 2 * BlockThresh));
  check(u_dimm0.max_act_count(bank) <= BlockThresh, $sformatf(
        "the DRAM's activation count of bg3 ba2 reached %0d, BLOCK_THRESH %0d",
        u_dimm0.max_act_count(bank), BlockThresh));
  check(u_dimm0.command_count(CMD_RFMSB) > rfms_before, "no RFMSB after the reset");
  $display("rh_reset: count %0d at the reset, %0d ACT and %0d RFMSB after it, highest count %0d, %0d RH_BLOCK violations",
           count_at_reset, acts_after, u_dimm0.command_count(CMD_RFMSB) - rfms_before,
           u_dimm0.max_act_count(bank), u_dimm0.violations_of("RH_BLOCK"));
endtask

// ---------------------------------------------------------------------------
// Cases from the review of the engine and scheduler rework
// ---------------------------------------------------------------------------

function bit debts_at(int debt);
  for (int s = 0; s < NumSc; s++) if (dimm_refresh_debt(s) != debt) return 1'b0;
  return 1'b1;
endfunction

function bit refreshed_since(int unsigned refs[NumSc]);
  for (int s = 0; s < NumSc; s++) if (dimm_refresh_count(s) == refs[s]) return 1'b0;
  return 1'b1;
endfunction

function bit any_bank_open();
  for (int s = 0; s < NumSc; s++) if (dimm_any_bank_open(s)) return 1'b1;
  return 1'b0;
endfunction

// Traffic leaves pages open in open-page mode, then firmware stops traffic and enters
// self-refresh by command. The entry closes the banks itself and the data reads back.
task automatic test_sr_entry_open_page();
  longint unsigned base;
  int unsigned refs[NumSc];
  int pulled_in;
  cfg.set_reference_refresh();
  bring_up();
  program_page(8000, 8);
  base = 64'h5800;
  durable_block(base, 16);

  // A pulled-in REFAB closes every bank. We start right after the one that follows an interval
  // end and brings both debts back to -PULLIN, so no refresh is requested for nearly an interval.
  pulled_in = -int'(cfg.ref_pullin);
  for (int i = 0; i < 3 * int'(cfg.ref_interval) && !debts_at(pulled_in); i++) @(posedge clk);
  for (int s = 0; s < NumSc; s++) refs[s] = dimm_refresh_count(s);
  for (int i = 0; i < 2 * int'(cfg.ref_interval) && !(refreshed_since(refs) && debts_at(pulled_in)); i++)
    @(posedge clk);

  // Rows opened on both subchannels just before the command
  for (int i = 0; i < 4; i++) send(i % NumPorts, line_read(i % NumPorts, base + i, 8'h7));
  drain();
  apb.write(RegCtrl, 0);
  apb.wait_idle();
  check(any_bank_open(),
        "scenario not reached: no page open before the self-refresh command");
  apb.write(RegPowerCmd, SrEnter);
  wait_power(PowerSelfRefresh);
  wait_asleep(200);
  apb.write(RegPowerCmd, SrExit);
  wait_power(PowerActive);
  apb.write(RegCtrl, 1);
  read_block(base, 16);
endtask

// Reads to row 0 of one bank wait in the queue while a command list opens that bank on
// another row and ends with it open. The reads must still return row 0's data.
task automatic test_list_act_queued();
  cmb_list_op_t list[$];
  cmb_list_op_t act;
  longint unsigned lines[4];
  cfg.set_reference_refresh();
  bring_up();
  program_page(0, 8);
  for (int i = 0; i < 4; i++) begin
    lines[i] = cfg.line_of(0, 2, 1, 0, i);
    send(i % NumPorts, line_write(i % NumPorts, lines[i], 8'h8));
  end
  drain();
  apb.wait_idle();

  list.delete();
  list.push_back(cmb_apb_driver::op(CMD_PREA, cmb_apb_driver::AllSc, (cfg.tim[1] + 7) / 8 + 40));
  act = cmb_apb_driver::op(CMD_ACT, 1, 4, 17'h55);
  act.bg = 2;
  act.ba = 1;
  list.push_back(act);
  list.push_back(cmb_apb_driver::op(ListOpEnd, 0, 0));
  apb.load_list(list);
  apb.start_list(1'b0);
  for (int i = 0; i < 4; i++) send(i % NumPorts, line_read(i % NumPorts, lines[i], 8'h9));
  apb.wait_list_done();
  drain();
  check(u_dimm0.command_count(CMD_ACT) > 0, "no ACT on subchannel 0");
endtask

// ---------------------------------------------------------------------------
// Dispatch of this file's tests
// ---------------------------------------------------------------------------

`CMB_POWER_TEST("reset_ctrl_alone", test_reset_ctrl_alone())
`CMB_POWER_TEST("power_min_time", test_power_min_time())
`CMB_POWER_TEST("rh_reset", test_rh_reset())
`CMB_POWER_TEST("sr_entry_open_page", test_sr_entry_open_page())
`CMB_POWER_TEST("list_act_queued", test_list_act_queued())
