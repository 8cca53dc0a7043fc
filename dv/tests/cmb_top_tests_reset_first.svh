// Top-level tests of each reset idle and in traffic, with accesses from the first cycle after it

// ---------------------------------------------------------------------------
// Watch while a reset is asserted
// ---------------------------------------------------------------------------

localparam int unsigned FirstPdIdle = 32'h0000_FFF0;
localparam int unsigned FirstSrIdle = 32'h00FF_0000;
localparam int unsigned FirstRefreshReset = 32'h0000_0220;

bit                  first_watch = 1'b0;
bit                  first_was_reset = 1'b0;
logic [Channels-1:0] first_pins;
int unsigned         first_reset_cycles = 0;
int unsigned         first_valid_in_reset = 0;
int unsigned         first_ports_valid_at_release = 0;
int unsigned         first_faults = 0;

function automatic void first_fault(string msg);
  first_faults++;
  if (first_faults <= 12) check(1'b0, msg);
  else test_errors++;
endfunction

// Sampled after the testbench drive settles. While either reset is low no port may be ready or
// hold a response, every slot is invalid and the DRAM reset pins are low under por_n and
// unchanged under rst_n alone. The first cycle after the release records which ports already
// present AR, AW and W.
always @(negedge clk) begin
  #0.15;
  if (first_watch) begin
    if (!(rst_n && por_n)) begin
      first_reset_cycles++;
      first_was_reset = 1'b1;
      for (int p = 0; p < int'(NumPorts); p++) begin
        if (s_axi_awready[p] !== 1'b0 || s_axi_wready[p] !== 1'b0 || s_axi_arready[p] !== 1'b0)
          first_fault($sformatf("p%0d ready during reset: aw %b w %b ar %b", p, s_axi_awready[p],
                                s_axi_wready[p], s_axi_arready[p]));
        if (s_axi_bvalid[p] !== 1'b0 || s_axi_rvalid[p] !== 1'b0)
          first_fault($sformatf("p%0d response during reset: bvalid %b rvalid %b", p,
                                s_axi_bvalid[p], s_axi_rvalid[p]));
        if (s_axi_awvalid[p] && s_axi_wvalid[p] && s_axi_arvalid[p]) first_valid_in_reset++;
      end
      for (int s = 0; s < NumSc; s++)
      for (int k = 0; k < SlotsPerCycle; k++)
      if (phy_slot[s][k].valid !== 1'b0) first_fault($sformatf("sc%0d slot %0d valid %b during reset", s, k,
                                                               phy_slot[s][k].valid));
      if (!por_n && dram_reset_n !== '0)
        first_fault($sformatf("dram_reset_n %b during por_n", dram_reset_n));
      if (por_n && dram_reset_n !== first_pins)
        first_fault($sformatf("dram_reset_n %b during rst_n alone, %b before it", dram_reset_n,
                              first_pins));
    end else if (first_was_reset) begin
      first_was_reset = 1'b0;
      for (int p = 0; p < int'(NumPorts); p++)
      if (s_axi_awvalid[p] && s_axi_wvalid[p] && s_axi_arvalid[p]) first_ports_valid_at_release++;
    end
  end
end

// ---------------------------------------------------------------------------
// Steps
// ---------------------------------------------------------------------------

function bit first_every_port_busy();
  for (int p = 0; p < int'(NumPorts); p++) if (sb.open_port(p) == 0) return 1'b0;
  return 1'b1;
endfunction

// Assert one reset just after the masters sampled the ports. The masters do not see por_n, so
// they are flushed and sampled again here, and the handshakes they sampled before the edge are
// dropped as rst_n drops them.
task automatic first_assert(bit power_on);
  @(negedge clk);
  #0.2;
  first_pins = dram_reset_n;
  if (power_on) por_n = 1'b0;
  else rst_n = 1'b0;
  #0.05;
  backpressure(0, 100);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].flush();
    master[p].in_reset = 1'b1;
    master[p].sample();
  end
  sb.controller_reset(power_on ? -1 : apb.last_idle_read, cycle);
  apb.traffic_may_start = 1'b0;
  apb.list_running = 1'b0;
  first_reset_cycles = 0;
  first_valid_in_reset = 0;
  first_ports_valid_at_release = 0;
  first_watch = 1'b1;
endtask

task automatic first_release(bit power_on);
  @(posedge clk);
  #0.7;
  if (power_on) por_n = 1'b1;
  else rst_n = 1'b1;
  reset_release_cycle = cycle;
endtask

// Registers after the reset, the first access in the first cycle after the release
task automatic first_registers(bit power_on);
  int unsigned st;
  int unsigned rdata;
  bit slverr;
  bit [1:0] pins_expected;
  pins_expected = power_on ? 2'b00 : 2'(first_pins);
  apb.access(1'b0, RegStatus, 0, 4'h0, st, slverr);
  check(!slverr && st[2] == pins_expected[0] && (NumSc < 4 || st[5] == pins_expected[1])
        && st[1:0] == 0 && !st[3] && st[15:8] == 0 && st[18:16] == 0
        && (NumSc < 4 || st[27:20] == 0), $sformatf(
        "STATUS 0x%08h slverr %0d in the first APB access after %s, DRAM reset pins %b", st,
        slverr, power_on ? "por_n" : "rst_n", pins_expected));
  apb.read_expect(RegCtrl, 0);
  apb.read_expect(RegPdIdle, 0);
  apb.read_expect(RegSrIdle, 0);
  apb.read_expect(RegRefresh, FirstRefreshReset);
  apb.read(RegIrqStatus, rdata);
  check(rdata == 0 && irq === 1'b0, $sformatf("IRQ_STATUS 0x%02h irq %b after the reset", rdata,
                                               irq));
endtask

// One reset, idle or with every port busy. Each port holds a read of a durable line and a write
// from the first cycle after the release (por_n alone leaves the masters running, so theirs are
// valid during the reset too); they must wait for traffic and then go through in the first
// ready cycle. Afterwards rst_n keeps the DRAM contents and por_n loses them.
task automatic first_round(bit power_on, bit busy, longint unsigned base);
  cmb_axi_burst reads[MaxPorts];
  int unsigned waited;
  int unsigned busy_ports;
  apb.write(RegPdIdle, FirstPdIdle);
  apb.write(RegSrIdle, FirstSrIdle);
  if (busy) begin
    for (int p = 0; p < int'(NumPorts); p++) begin
      master[p].addr_lo = base << 6;
      master[p].addr_hi = (base + 64) << 6;
    end
    backpressure(10, 80);
    fork
      random_traffic(100000, 50);
    join_none
    wait_cycles(300 + test_rng.range(300));
    waited = 0;
    while (!first_every_port_busy() && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    traffic_stop = 1'b1;
    @(posedge clk);
  end else begin
    drain();
    apb.wait_idle();
  end
  busy_ports = 0;
  for (int p = 0; p < int'(NumPorts); p++) if (sb.open_port(p) > 0) busy_ports++;

  if (!power_on) dimm_param("POSTPONE", 4);
  first_assert(power_on);
  traffic_stop = 1'b0;
  if (power_on) dimm_param("REF_CHECK", 0);
  check(busy ? busy_ports == NumPorts : busy_ports == 0, $sformatf(
        "scenario not reached: %0d of %0d ports held work at the %s reset", busy_ports, NumPorts,
        busy ? "busy" : "idle"));

  // Held requests, presented from the first cycle the masters may drive
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].first_ar = -1;
    master[p].first_aw = -1;
    reads[p] = line_read(p, base + 64 + p, 8'h11);
    send(p, reads[p]);
    send(p, line_write(p, base + 96 + p, 8'h12));
  end
  wait_cycles(4 + test_rng.range(6));
  first_release(power_on);
  first_registers(power_on);
  first_watch = 1'b0;
  check(first_reset_cycles >= 4, $sformatf("reset watched for %0d cycles", first_reset_cycles));
  check(first_ports_valid_at_release == NumPorts, $sformatf(
        "scenario not reached: %0d of %0d ports presented AR, AW and W in the first cycle after the release",
        first_ports_valid_at_release, NumPorts));
  if (power_on)
    check(first_valid_in_reset >= NumPorts, $sformatf(
          "scenario not reached: AR, AW and W valid in %0d port-cycles of the por_n reset",
          first_valid_in_reset));
  dram_reset_watch_pins(power_on);

  // Held off while traffic is disabled, then through in the first ready cycle
  wait_cycles(16);
  for (int p = 0; p < int'(NumPorts); p++) begin
    check(master[p].first_ar < 0 && master[p].first_aw < 0 && master[p].w_q.size() > 0
          && master[p].w_q[0].w_sent == 0, $sformatf(
          "p%0d took a transfer before traffic was enabled (AR %0d, AW %0d)", p, master[p].first_ar,
          master[p].first_aw));
    pwr_first_arready[p] = -1;
    pwr_first_awready[p] = -1;
  end
  pwr_watch_ready = 1'b1;
  if (power_on) first_power_up();
  else recover();
  drain();
  pwr_watch_ready = 1'b0;
  for (int p = 0; p < int'(NumPorts); p++)
  check(master[p].first_ar >= 0 && master[p].first_ar == pwr_first_arready[p]
        && master[p].first_aw == pwr_first_awready[p], $sformatf(
        "p%0d held AR accepted at %0d (ready from %0d), AW at %0d (ready from %0d)", p,
        master[p].first_ar, pwr_first_arready[p], master[p].first_aw, pwr_first_awready[p]));

  // After por_n every line counts as lost, so the block is written again before it is read
  if (power_on) durable_block(base, 128);
  else apb.wait_idle();
  $display("%s %s: %0d of %0d ports busy, %0d reset cycles, held AR accepted at cycle %0d (release at %0d)",
           test_name, busy ? "busy" : "idle", busy_ports, NumPorts, first_reset_cycles,
           master[0].first_ar, reset_release_cycle);
endtask

// The power-up list with a PREA to every subchannel once the DRAM reset is released. A device
// comes out of reset with every bank closed, but the DIMM model keeps the bank state it had, so
// without the PREA a bank that por_n found open would flag the first refresh.
task automatic first_power_up();
  cmb_list_op_t list[$];
  apb.program_timing();
  apb.program_map();
  apb.init_list(list);
  list.insert(2, cmb_apb_driver::op(CMD_PREA, cmb_apb_driver::AllSc, (cfg.tim[1] + 7) / 8 + 1));
  apb.load_list(list);
  apb.start_list(1'b1);
  apb.wait_list_done();
  enable_refresh();
endtask

// rst_n alone keeps the DRAM reset pins and por_n drives them low, from assertion to the list
task automatic dram_reset_watch_pins(bit power_on);
  if (power_on) check(dram_reset_n === '0, $sformatf("dram_reset_n %b after por_n", dram_reset_n));
  else check(dram_reset_n === first_pins, $sformatf("dram_reset_n %b after rst_n alone, %b before",
                                                    dram_reset_n, first_pins));
endtask

task automatic first_cycle_test(bit power_on);
  longint unsigned base;
  cfg.set_reference_refresh();
  bring_up();
  base = 64'h5400;
  durable_block(base, 128);
  first_round(power_on, 1'b0, base);
  first_round(power_on, 1'b1, base);
  random_traffic(300, 50);
  drain();
  read_block(base, 128);
endtask

task automatic test_reset_first_cycle();
  first_cycle_test(1'b0);
endtask

task automatic test_reset_por_alone();
  first_cycle_test(1'b1);
endtask

// ---------------------------------------------------------------------------
// DRAM reset of one channel while every port is busy
// ---------------------------------------------------------------------------

bit          dram_one_watch = 1'b0;
int unsigned dram_one_channel = 0;
int unsigned dram_one_low_cycles = 0;
int unsigned dram_one_held_cmds = 0;

// While the pin is low the list runs, so no subchannel may get an ACT, RD, WR or refresh
always @(negedge clk) begin
  if (dram_one_watch && rst_n && dram_reset_n[dram_one_channel] === 1'b0) begin
    dram_one_low_cycles++;
    for (int s = 0; s < NumSc; s++)
    for (int k = 0; k < SlotsPerCycle; k++)
    if (phy_slot[s][k].valid === 1'b1 && phy_slot[s][k].cmd inside {CMD_ACT, CMD_RD, CMD_WR,
                                                                     CMD_REFAB, CMD_REFSB,
                                                                     CMD_RFMAB, CMD_RFMSB}) begin
      dram_one_held_cmds++;
      if (dram_one_held_cmds <= 8)
        $display("[%0t] sc%0d command %0d while dram_reset_n[%0d] is low", $time, s,
                 phy_slot[s][k].cmd, dram_one_channel);
    end
  end
end

// The power-up steps for one channel: reset pulse, mode registers and ZQ calibration
function automatic void dram_one_list(ref dual_entry_t list[$], input int unsigned channel);
  int unsigned mask;
  mask = (channel == 0) ? 4'b0011 : 4'b1100;
  list.delete();
  list.push_back(dual_op(ListOpDramResetLow, mask, 20));
  list.push_back(dual_op(ListOpDramResetHigh, mask, 60));
  list.push_back(dual_op(CMD_PREA, mask, (cfg.tim[1] + 7) / 8 + 1));
  list.push_back(dual_op(CMD_MRW, mask, 4, 16'h0008));
  list.push_back(dual_op(CMD_MRW, mask, 4, 16'h0220));
  list.push_back(dual_op(CMD_MRW, mask, 4, 16'h0800));
  list.push_back(dual_op(CMD_MPC, mask, 60, 8'h05));
  list.push_back(dual_op(CMD_MPC, mask, 8, 8'h04));
  list.push_back(dual_op(ListOpEnd, 0, 0));
endfunction

// A line of the block on the given channel, for port p
function automatic longint unsigned dram_one_line(longint unsigned base, int unsigned channel,
                                                  int unsigned p);
  int unsigned found;
  found = 0;
  for (longint unsigned line = base; line < base + 64; line++)
  if (dual_loc(line).s / 2 == channel) begin
    if (found == p) return line;
    found++;
  end
  return base;
endfunction

task automatic dram_one_round(longint unsigned base, int unsigned channel);
  dual_entry_t list[$];
  logic [1:0] pins_low;
  int unsigned waited;
  int unsigned busy_ports;
  int unsigned held_before;
  longint rise;
  dram_one_list(list, channel);
  dual_load_list(list);
  dual_pins_seen.delete();
  pins_low = (channel == 0) ? 2'b10 : 2'b01;

  // Every port busy, then the list starts with traffic left on
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = base << 6;
    master[p].addr_hi = (base + 64) << 6;
  end
  backpressure(10, 80);
  fork
    random_traffic(100000, 50);
  join_none
  wait_cycles(300 + test_rng.range(300));
  waited = 0;
  while (!first_every_port_busy() && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  busy_ports = 0;
  for (int p = 0; p < int'(NumPorts); p++) if (sb.open_port(p) > 0) busy_ports++;
  check(busy_ports == NumPorts, $sformatf(
        "scenario not reached: %0d of %0d ports held work when the list started", busy_ports,
        NumPorts));
  dram_one_channel = channel;
  held_before = dram_one_held_cmds;
  dram_one_low_cycles = 0;
  dram_one_watch = 1'b1;
  dual_pins_on = 1'b1;
  apb.start_list(1'b0);

  // Wait for the pin to go low and come back
  waited = 0;
  while (dram_reset_n[channel] !== 1'b0 && waited < 2000) begin
    @(negedge clk);
    waited++;
  end

  // New bursts stop while the pin is low, so the ports' own queues are empty when it rises
  traffic_stop = 1'b1;
  while (dram_reset_n[channel] !== 1'b1 && waited < 4000) begin
    @(negedge clk);
    waited++;
  end
  rise = cycle;

  // Reads and writes of the reset channel on every port from the first cycle after the pin rises
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].first_ar = -1;
    master[p].first_aw = -1;
    send(p, line_read(p, dram_one_line(base + 64, channel, p), 8'h21));
    send(p, line_write(p, dram_one_line(base + 64, channel, p + NumPorts), 8'h22));
  end
  apb.wait_list_done();
  traffic_stop = 1'b0;
  drain();
  for (int p = 0; p < int'(NumPorts); p++)
    check(master[p].first_ar > rise && master[p].first_aw > rise, $sformatf(
          "p%0d held AR at %0d and AW at %0d, the pin rose at %0d", p, master[p].first_ar,
          master[p].first_aw, rise));
  dual_pins_on = 1'b0;
  dram_one_watch = 1'b0;

  check(dual_pins_seen.size() == 2 && dual_pins_seen[0] === pins_low
        && dual_pins_seen[1] === 2'b11, $sformatf(
        "dram_reset_n took %0d levels during the channel %0d list, first %b", dual_pins_seen.size(),
        channel, dual_pins_seen.size() > 0 ? dual_pins_seen[0] : 2'bxx));
  check(dram_one_low_cycles >= 20, $sformatf(
        "scenario not reached: dram_reset_n[%0d] low for %0d cycles", channel,
        dram_one_low_cycles));
  check(dram_one_held_cmds == held_before, $sformatf(
        "%0d ACT, RD, WR or refresh commands while dram_reset_n[%0d] was low",
        dram_one_held_cmds - held_before, channel));
  $display("dual_dram_reset_one: channel %0d, %0d ports busy at the list start, pin low %0d cycles, rose at cycle %0d, p0 AR accepted at %0d",
           channel, busy_ports, dram_one_low_cycles, rise, master[0].first_ar);
endtask

// Each channel in turn gets a DRAM reset and its power-up steps from a list started while all
// eight ports run traffic. The other channel's pin stays high and its data stay intact.
task automatic test_dual_dram_reset_one();
  longint unsigned base;
  if (!dual_guard()) return;
  dual_reset_map();
  cfg.set_reference_refresh();
  dual_bring_up();
  base = 64'h4_4000;
  durable_block(base, 128);
  dram_one_round(base, 1);
  dram_one_round(base, 0);
  random_traffic(300, 50);
  drain();
  read_block(base, 128);
  check(dram_reset_n === '1, "a DRAM reset pin low at the end");
  for (int s = 0; s < DualSc; s++)
    check(dimm_max_debt_seen(s) <= cfg.ref_postpone, $sformatf(
          "s%0d owed %0d refreshes, limit %0d", s, dimm_max_debt_seen(s), cfg.ref_postpone));
endtask

// ---------------------------------------------------------------------------
// Dispatch of this file's tests
// ---------------------------------------------------------------------------

`CMB_POWER_TEST("reset_first_cycle", test_reset_first_cycle())
`CMB_POWER_TEST("reset_por_alone", test_reset_por_alone())
`CMB_DUAL_TEST("dual_dram_reset_one", test_dual_dram_reset_one())
