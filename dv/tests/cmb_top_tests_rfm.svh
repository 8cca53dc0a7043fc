// Random traffic under low row-hammer thresholds, included into the testbench top

// RFMs on the PHY slots by subchannel and form (0 RFMAB, 1 RFMSB), and how many of them were
// followed by an ACT to a bank they covered, which shows traffic going on across them
bit                random_rfm_on = 1'b0;
int unsigned       random_rfm_seen   [NumSc][2];
int unsigned       random_rfm_resumed[NumSc];
bit [NumBanks-1:0] random_rfm_covered[NumSc];

initial
  for (int s = 0; s < NumSc; s++) begin
    random_rfm_seen[s] = '{0, 0};
    random_rfm_resumed[s] = 0;
    random_rfm_covered[s] = '0;
  end

always @(negedge clk)
  if (random_rfm_on && rst_n)
    for (int s = 0; s < NumSc; s++)
      for (int k = 0; k < SlotsPerCycle; k++) begin
        cmb_slot_t slot;
        int unsigned bank;
        slot = phy_slot[s][k];
        if (slot.valid !== 1'b1) continue;
        bank = 32'({slot.bg, slot.ba});
        case (slot.cmd)
          CMD_RFMAB: begin
            random_rfm_seen[s][0]++;
            random_rfm_covered[s] = '1;
          end
          CMD_RFMSB: begin
            random_rfm_seen[s][1]++;
            for (int b = 0; b < NumBanks; b++) random_rfm_covered[s][b] = (b % 4 == int'(slot.ba));
          end
          CMD_ACT:
          if (random_rfm_covered[s][bank]) begin
            random_rfm_resumed[s]++;
            random_rfm_covered[s] = '0;
          end
          default: ;
        endcase
      end

// Fewest RFMs of the phase's form, and fewest of them followed by an ACT to a covered bank, that
// every subchannel must show in each phase
localparam int unsigned RandomRfmMinimum = 10;
localparam int unsigned RandomRfmResumedMinimum = 5;

// Per subchannel, three banks of different indices, each with four hot rows of two lines, so
// that the hot lines keep missing and every bank crosses the thresholds many times
function automatic void random_rfm_hot_set(ref longint unsigned hot[$]);
  for (int s = 0; s < NumSc; s++) begin
    int unsigned first_index;
    first_index = test_rng.range(3);
    for (int h = 0; h < 3; h++) begin
      int unsigned bg;
      int unsigned ba;
      bg = test_rng.range(NumBg - 1);
      ba = (first_index + h) % 4;
      for (int r = 0; r < 4; r++) begin
        int unsigned row;
        row = test_rng.range(16'hFFFF);
        for (int c = 0; c < 2; c++)
          hot.push_back(cfg.line_of(s, bg, ba, row, test_rng.range(row_lines() - 1)));
      end
    end
  end
endfunction

// One phase: thresholds drawn low, with BLOCK_THRESH just above RFM_THRESH, then random traffic
// from every port and the counts at the slots. The decrements are kept small so that the RFMs,
// not the refreshes, pay for most of the activations.
task automatic random_rfm_phase(bit same_bank, int unsigned bursts);
  int unsigned rfm_thresh;
  int unsigned block_thresh;
  int unsigned ref_dec;
  int unsigned rfm_dec;
  int unsigned form;
  int unsigned seen_before[NumSc];
  int unsigned resumed_before[NumSc];
  int unsigned judged_before;
  int unsigned named_before;
  int unsigned blocked_banks;
  longint      start;
  rfm_thresh = 4 + test_rng.range(12);
  block_thresh = rfm_thresh + 1 + test_rng.range(3);
  rfm_dec = 1 + test_rng.range(3);
  ref_dec = test_rng.range(2);
  form = same_bank ? 1 : 0;
  program_row_hammer(rfm_thresh, block_thresh, ref_dec, rfm_dec, same_bank);
  for (int s = 0; s < NumSc; s++) begin
    seen_before[s] = random_rfm_seen[s][form];
    resumed_before[s] = random_rfm_resumed[s];
    random_rfm_covered[s] = '0;
    for (int b = 0; b < NumBanks; b++) slot_count_max[s][b] = slot_count[s][b];
  end
  judged_before = rfm_bound_judged;
  named_before = rfm_name_checked;
  start = cycle;

  fork
    begin
      random_traffic(bursts, 40 + test_rng.range(20));
      status_stop = 1'b1;
    end
    poll_status();
  join
  drain();

  blocked_banks = 0;
  for (int s = 0; s < NumSc; s++)
    for (int b = 0; b < NumBanks; b++) if (slot_count_max[s][b] >= block_thresh) blocked_banks++;
  $display("random_rfm %s phase: RFM_THRESH %0d, BLOCK_THRESH %0d, REF_DEC %0d, RFM_DEC %0d, %0d cycles, %0d banks reached BLOCK_THRESH, %0d RFM requests judged, %0d RFMSB checked against the name",
           same_bank ? "RFMSB" : "RFMAB", rfm_thresh, block_thresh, ref_dec, rfm_dec, cycle - start,
           blocked_banks, rfm_bound_judged - judged_before, rfm_name_checked - named_before);
  for (int s = 0; s < NumSc; s++) begin
    int unsigned seen;
    int unsigned resumed;
    seen = random_rfm_seen[s][form] - seen_before[s];
    resumed = random_rfm_resumed[s] - resumed_before[s];
    $display("random_rfm %s phase: sc%0d %0d RFM, %0d followed by an ACT to a covered bank",
             same_bank ? "RFMSB" : "RFMAB", s, seen, resumed);
    check(seen >= RandomRfmMinimum, $sformatf(
          "scenario not reached: sc%0d saw %0d %s, at least %0d needed", s, seen,
          same_bank ? "RFMSB" : "RFMAB", RandomRfmMinimum));
    check(resumed >= RandomRfmResumedMinimum, $sformatf(
          "scenario not reached: sc%0d saw %0d RFM followed by an ACT to a covered bank, at least %0d needed",
          s, resumed, RandomRfmResumedMinimum));
  end
  check(rfm_bound_judged > judged_before, "scenario not reached: no RFM request judged against its bound");
  if (same_bank)
    check(rfm_name_checked > named_before, "scenario not reached: no RFMSB checked against the named index");
endtask

// Thousands of random bursts from every port over a hot set of rows, with RFM_THRESH and
// BLOCK_THRESH drawn low, once with RFMSB and once with RFMAB in an order the seed picks. The
// refresh mode and the page policy are drawn too.
task automatic test_random_rfm();
  longint unsigned hot[$];
  bit same_bank_refresh;
  bit same_bank_first;
  int unsigned page_policy;
  int unsigned bursts;
  mirror_row_hammer_reset();
  cfg.set_hashed_map();
  cfg.set_reference_refresh();
  same_bank_refresh = test_rng.range(1);
  if (same_bank_refresh) cfg.ref_enable = 1'b0;
  bring_up();
  if (same_bank_refresh) program_refresh_mode(1'b1, 650, 2, 2);
  page_policy = test_rng.range(2);
  case (page_policy)
    0: program_page(64, 8);
    1: program_page(0, 8);
    default: apb.write(RegPage, 64 | (8 << 16) | (1 << 24));
  endcase
  same_bank_first = test_rng.range(1);
  $display("random_rfm: %s refresh, %s, RFMSB phase %s",
           same_bank_refresh ? "same-bank" : "all-bank",
           page_policy == 0 ? "page timeout 64" : page_policy == 1 ? "pages left open" : "close-page mode",
           same_bank_first ? "first" : "second");

  random_rfm_hot_set(hot);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].hot_line = hot;
    master[p].pct_hot = 80;
    master[p].addr_lo = 0;
    master[p].addr_hi = 64'h100_0000;
    master[p].pct_long = 3;
    master[p].pct_partial_strb = 25;
  end
  backpressure(15, 80);
  bursts = NumSc * (Edge ? 300 : 400);
  random_rfm_on = 1'b1;
  random_rfm_phase(same_bank_first, bursts);
  random_rfm_phase(!same_bank_first, bursts);

  // Read back of the hot lines
  backpressure(0, 100);
  foreach (hot[i]) send(i % NumPorts, line_read(i % NumPorts, hot[i], 8'(i)));
  drain();
  random_rfm_on = 1'b0;
endtask

`CMB_TOP_TEST("random_rfm", cycle_budget = 400_000; test_random_rfm())
