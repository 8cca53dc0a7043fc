// Top-level tests of the scheduler, refresh, row hammer and arbiter, included into the testbench top

// ---------------------------------------------------------------------------
// Slot monitor
// ---------------------------------------------------------------------------

// Row-hammer settings as programmed, mirrored by the monitor's own activation counts
int unsigned rh_rfm_thresh = 0;
int unsigned rh_block_thresh = 0;
int unsigned rh_ref_dec = 0;
int unsigned rh_rfm_dec = 0;
bit          rh_rfm_same_bank = 1'b0;
bit          ref_same_bank_mode = 1'b0;

// An RFM picked in the cycles around the refresh falling due may still be in the pipeline
localparam int unsigned RfmGrace = 4;

int unsigned slot_count    [NumSc][NumBanks];
int unsigned slot_count_max[NumSc][NumBanks];
int          refsb_next    [NumSc];
int unsigned slot_errors = 0;

// Refresh and RFM events
longint      refab_seen[NumSc];
longint      refsb_seen[NumSc];
longint      rfm_seen[NumSc];
longint      last_refresh_time[NumSc];
longint      last_rfm_time[NumSc];
longint      refsb_until[NumSc];
int          refsb_index[NumSc];
longint      beside_refsb[NumSc];
longint      act_with_refsb[NumSc];
longint      debt_owed_since[NumSc];
longint      owed_refresh_met_rfm = 0;

// Read column spacing
bit          col_stats_on = 1'b0;
longint      col_last_rd[NumSc];
int          col_last_bg[NumSc];
longint      col_pairs = 0;
longint      col_pairs_ccd_s = 0;
longint      col_pairs_same_bg = 0;

// Longest run of WR commands between two RD commands, per subchannel
bit          wr_run_on = 1'b0;
int unsigned wr_run[NumSc];
int unsigned wr_run_max[NumSc];
longint      window_rd[NumSc];
longint      window_wr[NumSc];

// WR commands per subchannel, by cycle
bit          wr_log_on = 1'b0;
longint      wr_log[NumSc][$];

// Last ACT per bank, with its row, and the first RD, WR or close of that row (-1 until then)
longint      act_time[NumSc][NumBanks];
int unsigned act_row [NumSc][NumBanks];
longint      use_time[NumSc][NumBanks];

// RFM service bound: stretches from a request cycle R of a bank to the next REF or RFM. An
// urgent refresh moves R, while the index counts as requested from the first cycle of its
// earliest running stretch, which does not move, or from the cycle the RFMSB request named it
// while that name lasts.
int unsigned rfm_walk_owed[NumSc];
bit          rfm_cond_pre[NumSc][NumBanks];
bit          rfm_cond_prev[NumSc][NumBanks];
longint      rfm_first[NumSc][NumBanks];
longint      rfm_start[NumSc][NumBanks];
longint      rfm_deadline[NumSc][NumBanks];
bit          rfm_exempt[NumSc][NumBanks];
longint      rfm_requested[NumSc][4];
bit          rfm_index_at_thresh[NumSc][4];
bit          rfm_urgent_ref[NumSc];
bit          rfm_urgent_plain[NumSc];
bit          rfm_urgent_prev[NumSc];
int unsigned rfm_banks[NumSc][NumBanks];
bit          rfm_held_index[NumSc][4];
longint      rfm_last_maint[NumSc];
bit          rfm_last_all[NumSc];
bit          rfm_last_index[NumSc][4];
int unsigned rfm_bound_judged = 0;
int unsigned rfm_name_checked = 0;
int unsigned rfm_bound_restarted = 0;
longint      rfm_bound_worst = 0;
bit          rfm_from_restart[NumSc][NumBanks];

// A row opened by the ACT that took its bank to RFM_THRESH, with no RD or WR yet. The bank does
// not request its RFM until the row has had one or is closed.
bit          rfm_fresh[NumSc][NumBanks];

// Indices the RFMSB request named while the stretch of a bank ran. A REFSB or RFMSB of one of
// them holds the RFM for tRFC_sb.
bit [3:0]    rfm_named_in[NumSc][NumBanks];

// The index the RFMSB request names. It counts as requested from the cycle it was named until
// one of the events under Activation counters ends the name, and it outlives the stretches.
// A name given while the debt may have differed from the model's by one is not sure, because
// the controller may have held back another index than the monitor did.
int          rfm_name[NumSc];
longint      rfm_name_since[NumSc];
bit          rfm_name_sure[NumSc];
bit          rfm_name_owed[NumSc];
bit          rfm_sre_now[NumSc];
bit          rfm_self_refresh[NumSc];
bit          rfm_same_bank_field = 1'b0;
bit          rfm_same_bank_cleared = 1'b0;

// Every name with the cycle it ended (-1 while it lasts), kept while a directed test asks
typedef struct {
  int     sc;
  int     index;
  longint since;
  longint ended;
} rfm_name_t;
rfm_name_t rfm_names[$];

// Threshold writes seen on the APB port, list runs and power-sequencer holds
int unsigned rfm_thresh_fields = 0;
bit          rfm_thresh_written = 1'b0;
bit          rfm_list_prev = 1'b0;
bit          rfm_restart = 1'b0;
bit          rfm_power_held = 1'b0;
bit          rfm_power_asleep = 1'b0;
bit          rfm_exit_seen[NumSc];
longint      rfm_exit_ready[NumSc];
longint      rfm_power_resume = -1;

// Every stretch that a REF or RFM ended, kept while a directed test asks for them
bit rfm_ended_on = 1'b0;
typedef struct {
  int     sc;
  int     bank;
  longint first;
  longint start;
  longint deadline;
  longint served;
  bit     exempt;
} rfm_stretch_t;
rfm_stretch_t rfm_ended[$];

// REF and RFM commands of the cycle, and power sequencer commands
bit          maint_now[NumSc];
bit          maint_all[NumSc];
bit          maint_refab[NumSc];
bit          maint_refsb[NumSc][4];
bit          maint_rfmsb[NumSc][4];
bit          power_now[NumSc];

function void slot_error(string msg);
  slot_errors++;
  test_errors++;
  if (slot_errors <= 20) $display("[%0t] SLOT CHECK FAILED: %s", $time, msg);
endfunction

function int dimm_debt(int s);
  return dimm_refresh_debt(s);
endfunction

// Banks a refresh or RFM covers: all, or index ba in every group
function bit covers(bit all_bank, int unsigned index, int unsigned bank);
  return all_bank || (bank % 4 == index);
endfunction

// The monitor's functions are static methods of a class, so each is compiled once. Verilator
// inlines a module function into its caller and unrolls the loops around it, and as module
// functions the monitor made one function of about 185,000 lines per two subchannels. Leave
// the loops unrolled, because Verilator 5.052 gave wrong results in them when they were kept
// rolled with unroll_disable.
class cmb_slot_monitor;

  // An RFM must have a covered bank at RFM_THRESH and wait behind an owed refresh that covers
  // such a bank. Which index an RFMSB serves first is judged by the stretches it ends.
  static function void check_rfm(int s, cmb_slot_t slot);
    bit all_bank;
    bit needed;
    all_bank = (slot.cmd == CMD_RFMAB);
    needed = 1'b0;
    for (int b = 0; b < NumBanks; b++)
      if (rh_rfm_thresh != 0 && slot_count[s][b] >= rh_rfm_thresh && covers(all_bank, 32'(slot.ba), b))
        needed = 1'b1;
    if (!needed)
      slot_error($sformatf("sc%0d %s ba%0d in cycle %0d with no covered bank at RFM_THRESH %0d", s,
                           all_bank ? "RFMAB" : "RFMSB", slot.ba, cycle, rh_rfm_thresh));
    if (all_bank == rh_rfm_same_bank)
      slot_error($sformatf("sc%0d %s in cycle %0d, ROW_HAMMER0.RFM_SAME_BANK is %0d", s,
                           all_bank ? "RFMAB" : "RFMSB", cycle, rh_rfm_same_bank));
    if (debt_owed_since[s] >= 0 && cycle - debt_owed_since[s] > RfmGrace)
      for (int b = 0; b < NumBanks; b++) begin
        if (!covers(all_bank, 32'(slot.ba), b) || rh_rfm_thresh == 0) continue;
        if (!covers(!ref_same_bank_mode, 32'(refsb_next[s]), b)) continue;
        if (slot_count[s][b] < rh_rfm_thresh) continue;
        slot_error($sformatf(
                   "sc%0d RFM in cycle %0d ahead of the refresh owed since cycle %0d, which covers bg%0d ba%0d at count %0d",
                   s, cycle, debt_owed_since[s], b / 4, b % 4, slot_count[s][b]));
        break;
      end
  endfunction

  static function void lower_counts(int s, bit all_bank, int unsigned index, int unsigned amount);
    for (int b = 0; b < NumBanks; b++)
      if (covers(all_bank, index, b))
        slot_count[s][b] = (slot_count[s][b] > amount) ? slot_count[s][b] - amount : 0;
  endfunction

  // A controller reset drops every open stretch, and its compare walk owes 32 steps from the
  // first cycle after it
  static function void rfm_bound_reset(int s);
    rfm_walk_owed[s] = 32;
    rfm_last_maint[s] = -1;
    rfm_urgent_prev[s] = 1'b0;
    rfm_exit_seen[s] = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      rfm_cond_prev[s][b] = 1'b0;
      rfm_start[s][b] = -1;
      rfm_fresh[s][b] = 1'b0;
    end
    rfm_name[s] = -1;
    rfm_name_sure[s] = 1'b0;
    rfm_self_refresh[s] = 1'b0;
    rfm_thresh_fields = 0;
    rfm_thresh_written = 1'b0;
    rfm_same_bank_field = 1'b0;
    rfm_same_bank_cleared = 1'b0;
    rfm_list_prev = 1'b0;
    rfm_restart = 1'b0;
    rfm_power_held = 1'b0;
    rfm_power_asleep = 1'b0;
    rfm_power_resume = -1;
  endfunction

  // Once per cycle: a write that changes RFM_THRESH or BLOCK_THRESH, with its byte strobes, in its
  // APB access cycle, and the cycles in which a list run or a power-sequencer hold has ended
  static function void rfm_bound_cycle();
    int unsigned fields;
    rfm_restart = 1'b0;
    rfm_same_bank_cleared = 1'b0;
    if (u_apb.psel === 1'b1 && u_apb.penable === 1'b1 && u_apb.pwrite === 1'b1
        && u_apb.pready === 1'b1 && u_apb.pslverr !== 1'b1 && u_apb.paddr == RegRowHammer0) begin
      fields = rfm_thresh_fields;
      for (int k = 0; k < 4; k++) if (u_apb.pstrb[k]) fields[8*k+:8] = u_apb.pwdata[8*k+:8];
      fields &= 32'h01FF_01FF;
      if (fields != rfm_thresh_fields) rfm_thresh_written = 1'b1;
      rfm_thresh_fields = fields;
      if (u_apb.pstrb[3]) begin
        if (rfm_same_bank_field && !u_apb.pwdata[31]) rfm_same_bank_cleared = 1'b1;
        rfm_same_bank_field = u_apb.pwdata[31];
      end
    end
    if (rfm_list_prev && !list_on()) rfm_restart = 1'b1;
    rfm_list_prev = list_on();
    if (rfm_power_resume >= 0 && cycle >= rfm_power_resume) begin
      rfm_restart = 1'b1;
      rfm_power_held = 1'b0;
      rfm_power_asleep = 1'b0;
      rfm_power_resume = -1;
      for (int s = 0; s < NumSc; s++) rfm_exit_seen[s] = 1'b0;
    end
  endfunction

  // The model's debt, plus one when its interval ends within the grace, because the controller's
  // interval can end a cycle or two ahead of the model's
  static function int rfm_debt_ahead(int s);
    longint ahead;
    ahead = dimm_cycles_to_interval_end(s);
    return dimm_debt(s) + ((ahead >= 0 && ahead <= RfmGrace) ? 1 : 0);
  endfunction

  static function bit list_on();
    return apb != null && apb.list_running;
  endfunction

  // Counts and the pending refresh as the cycle starts. For letting a command pass a bank, the
  // refresh counts as urgent by the debt the controller may already have. For moving R, it counts
  // as urgent by the model's debt alone, which starts counting after the controller's.
  static function void rfm_bound_begin(int s);
    int debt;
    int plain;
    bit next_at_thresh;
    maint_now[s] = 1'b0;
    maint_all[s] = 1'b0;
    maint_refab[s] = 1'b0;
    power_now[s] = 1'b0;
    for (int i = 0; i < 4; i++) begin
      maint_refsb[s][i] = 1'b0;
      maint_rfmsb[s][i] = 1'b0;
      rfm_index_at_thresh[s][i] = 1'b0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      rfm_cond_pre[s][b] = rh_rfm_thresh != 0 && slot_count[s][b] >= rh_rfm_thresh && rfm_walk_owed[s] == 0
          && !rfm_fresh[s][b];
      if (rh_rfm_thresh != 0 && slot_count[s][b] >= rh_rfm_thresh) rfm_index_at_thresh[s][b%4] = 1'b1;
    end
    debt = rfm_debt_ahead(s);
    plain = dimm_debt(s);
    next_at_thresh = ref_same_bank_mode ? rfm_index_at_thresh[s][refsb_next[s]]
        : (rfm_index_at_thresh[s][0] || rfm_index_at_thresh[s][1] || rfm_index_at_thresh[s][2]
           || rfm_index_at_thresh[s][3]);
    rfm_urgent_ref[s] = debt >= int'(cfg.ref_postpone) || (debt > 0 && next_at_thresh);
    rfm_urgent_plain[s] = plain >= int'(cfg.ref_postpone) || (plain > 0 && next_at_thresh);
    for (int i = 0; i < 4; i++)
      rfm_held_index[s][i] = rfm_urgent_ref[s] && (!ref_same_bank_mode || i == refsb_next[s]);
    rfm_name_owed[s] = rfm_name[s] >= 0 && plain > 0 && (!ref_same_bank_mode || rfm_name[s] == refsb_next[s]);
    rfm_sre_now[s] = 1'b0;
  endfunction

  // The power sequencer holds both schedulers from its entry until tXP or tXS after the later
  // exit. A PREA that no SRE follows ends its hold without a mark on the slots, so the hold is
  // taken as ended once the scheduler places a command again.
  static function void rfm_bound_power(int s, cmb_slot_t slot);
    if (list_on()) return;
    case (slot.cmd)
      CMD_PREA: rfm_power_held = 1'b1;
      CMD_PDE, CMD_SRE: begin
        rfm_power_held = 1'b1;
        rfm_power_asleep = 1'b1;
      end
      CMD_PDX, CMD_SRX: begin
        longint ready;
        int unsigned exit_wait;
        exit_wait = (slot.cmd == CMD_PDX) ? cfg.tim[18] : cfg.tim[17];
        ready = cycle + 1 + ((exit_wait + 7) / 8 > 1 ? (exit_wait + 7) / 8 : 1);
        rfm_exit_seen[s] = 1'b1;
        rfm_exit_ready[s] = ready;
        if (rfm_exit_seen[0] && rfm_exit_seen[1])
          rfm_power_resume = (rfm_exit_ready[0] > rfm_exit_ready[1]) ? rfm_exit_ready[0] : rfm_exit_ready[1];
      end
      CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB:
      if (!rfm_power_asleep) rfm_power_held = 1'b0;
      default: ;
    endcase
  endfunction

  static function void rfm_bound_command(int s, cmb_slot_t slot);
    rfm_bound_power(s, slot);
    if (slot.cmd == CMD_SRE) begin
      rfm_sre_now[s] = 1'b1;
      rfm_self_refresh[s] = 1'b1;
    end
    if (slot.cmd == CMD_SRX) rfm_self_refresh[s] = 1'b0;
    case (slot.cmd)
      CMD_PREA, CMD_PDE, CMD_SRE: if (!list_on()) power_now[s] = 1'b1;
      CMD_REFAB, CMD_RFMAB: begin
        maint_now[s] = 1'b1;
        maint_all[s] = 1'b1;
        if (slot.cmd == CMD_REFAB) maint_refab[s] = 1'b1;
        rfm_walk_owed[s] += 32;
      end
      CMD_REFSB, CMD_RFMSB: begin
        maint_now[s] = 1'b1;
        if (slot.cmd == CMD_REFSB) maint_refsb[s][slot.ba] = 1'b1;
        else maint_rfmsb[s][slot.ba] = 1'b1;
        rfm_walk_owed[s] += 8;
      end
      default: ;
    endcase
  endfunction

  // Banks that the RFM of bank b and an urgent refresh cover together, closed one PRE a cycle
  static function int unsigned rfm_cover_banks(int s, int b);
    if (!rh_rfm_same_bank || (rfm_urgent_ref[s] && !ref_same_bank_mode)) return 32;
    if (!rfm_urgent_ref[s] || refsb_next[s] == b % 4) return 8;
    return 16;
  endfunction

  // Latest cycle for the REF or RFM that ends a stretch of bank b from R
  static function longint rfm_bound_deadline(int s, int b, longint start, int unsigned banks);
    int unsigned close;
    int unsigned gap;
    longint deadline;
    close = cfg.tim[2];
    if (cfg.tim[11] > close) close = cfg.tim[11];
    if (cfg.tim[16] + 8 + cfg.tim[12] > close) close = cfg.tim[16] + 8 + cfg.tim[12];
    deadline = start + (close + 7) / 8 + (cfg.tim[1] + 7) / 8 + banks + 8;
    if (rfm_last_maint[s] < 0) return deadline;
    gap = rfm_last_all[s] ? cfg.tim[13] : 0;
    for (int i = 0; i < 4; i++)
      if (rfm_last_index[s][i]) begin
        int unsigned needed;
        needed = (!rh_rfm_same_bank || i == b % 4 || rfm_named_in[s][b][i]) ? cfg.tim[14] : cfg.tim[19];
        if (needed > gap) gap = needed;
      end
    if (rfm_last_maint[s] + (gap + 7) / 8 + 4 > deadline) deadline = rfm_last_maint[s] + (gap + 7) / 8 + 4;
    return deadline;
  endfunction

  // A stretch ended by this cycle's REF or RFM must end in time, not by a refresh that is not
  // urgent (unless it was chosen before the request), and by a command that covers the bank
  // unless it may pass it: a REF or RFM in R + 1 or R + 2, an urgent refresh, an RFMSB while an
  // urgent refresh holds the bank's own index, or an RFMSB to an index requested before R, or to
  // a lower index requested from R itself
  static function void rfm_bound_judge(int s, int b);
    int index;
    bit passed;
    bit refresh;
    index = b % 4;
    refresh = maint_refab[s] || maint_refsb[s][0] || maint_refsb[s][1] || maint_refsb[s][2]
        || maint_refsb[s][3];
    rfm_bound_judged++;
    if (rfm_from_restart[s][b]) rfm_bound_restarted++;
    if (cycle - rfm_start[s][b] > rfm_bound_worst) rfm_bound_worst = cycle - rfm_start[s][b];
    if (cycle > rfm_deadline[s][b]) begin
      slot_error($sformatf("sc%0d bg%0d ba%0d requested an RFM in cycle %0d, the first REF or RFM came in cycle %0d, bound %0d",
                           s, b / 4, index, rfm_start[s][b], cycle, rfm_deadline[s][b]));
    end
    if (refresh && !rfm_urgent_ref[s] && cycle > rfm_start[s][b] + 2) begin
      slot_error($sformatf("sc%0d bg%0d ba%0d requested an RFM in cycle %0d, and a refresh that is not urgent went out in cycle %0d",
                           s, b / 4, index, rfm_start[s][b], cycle));
      return;
    end
    if (maint_all[s] || maint_refsb[s][index] || maint_rfmsb[s][index]) return;
    passed = cycle <= rfm_start[s][b] + 2;
    for (int i = 0; i < 4; i++) begin
      if (maint_refsb[s][i] && rfm_urgent_ref[s]) passed = 1'b1;
      if (maint_rfmsb[s][i] && rfm_held_index[s][index]) passed = 1'b1;
      if (maint_rfmsb[s][i] && rfm_requested[s][i] >= 0
          && (rfm_requested[s][i] < rfm_start[s][b] || (i < index && rfm_requested[s][i] == rfm_start[s][b])))
        passed = 1'b1;
    end
    if (!passed)
      for (int i = 0; i < 4; i++)
        if (maint_refsb[s][i] || maint_rfmsb[s][i])
          slot_error($sformatf("sc%0d bg%0d ba%0d requested an RFM in cycle %0d, but %s %0d, requested from cycle %0d, went first in cycle %0d",
                               s, b / 4, index, rfm_start[s][b], maint_refsb[s][i] ? "REFSB" : "RFMSB",
                               i, rfm_requested[s][i], cycle));
  endfunction

  static function void rfm_bound_open(int s, int b, longint first);
    rfm_first[s][b] = first;
    rfm_named_in[s][b] = '0;
    rfm_start[s][b] = (rfm_urgent_plain[s] && !rfm_urgent_prev[s]) ? first + 1 : first;
    rfm_banks[s][b] = rfm_cover_banks(s, b);
    rfm_deadline[s][b] = rfm_bound_deadline(s, b, rfm_start[s][b], rfm_banks[s][b]);
    rfm_exempt[s][b] = list_on() || rfm_power_held || rfm_thresh_written;
    rfm_from_restart[s][b] = rfm_restart;
  endfunction

  static function void rfm_bound_close(int s, int b);
    rfm_stretch_t ended;
    if (!rfm_exempt[s][b]) rfm_bound_judge(s, b);
    ended.sc = s;
    ended.bank = b;
    ended.first = rfm_first[s][b];
    ended.start = rfm_start[s][b];
    ended.deadline = rfm_deadline[s][b];
    ended.served = cycle;
    ended.exempt = rfm_exempt[s][b];
    if (rfm_ended_on) rfm_ended.push_back(ended);
    rfm_start[s][b] = -1;
  endfunction

  // A running stretch is not judged once the list or a power-sequencer hold has touched it, or a
  // threshold write has restarted the compare walk under it. R moves to the cycle after a refresh
  // turns urgent, and a new stretch starts where the list run or the hold has ended.
  static function void rfm_bound_bank(int s, int b);
    bit cond;
    cond = rfm_cond_pre[s][b] && !maint_now[s];
    if (rfm_start[s][b] >= 0) begin
      if (power_now[s] || rfm_power_held || list_on() || rh_rfm_thresh == 0 || rfm_thresh_written)
        rfm_exempt[s][b] = 1'b1;
      if (!maint_now[s] && !rfm_exempt[s][b]) begin
        if (rfm_urgent_plain[s] && !rfm_urgent_prev[s]) begin
          rfm_start[s][b] = cycle + 1;
          if (rfm_cover_banks(s, b) > rfm_banks[s][b]) rfm_banks[s][b] = rfm_cover_banks(s, b);
          rfm_deadline[s][b] = rfm_bound_deadline(s, b, rfm_start[s][b], rfm_banks[s][b]);
        end else if (rfm_cover_banks(s, b) > rfm_banks[s][b]) begin
          rfm_banks[s][b] = rfm_cover_banks(s, b);
          rfm_deadline[s][b] = rfm_bound_deadline(s, b, rfm_start[s][b], rfm_banks[s][b]);
        end
      end
      if (maint_now[s]) rfm_bound_close(s, b);
      else if (!rfm_exempt[s][b] && cycle > rfm_deadline[s][b]) begin
        slot_error($sformatf("sc%0d bg%0d ba%0d requested an RFM in cycle %0d at count %0d, and no REF or RFM came by cycle %0d",
                             s, b / 4, b % 4, rfm_start[s][b], slot_count[s][b], rfm_deadline[s][b]));
        rfm_exempt[s][b] = 1'b1;
      end
    end
    if (cond && ((rfm_start[s][b] < 0 && !rfm_cond_prev[s][b]) || (rfm_restart && rfm_exempt[s][b])))
      rfm_bound_open(s, b, cycle);
    rfm_cond_prev[s][b] = cond;
  endfunction

  static function void rfm_name_end(int s);
    if (rfm_ended_on)
      foreach (rfm_names[k])
        if (rfm_names[k].sc == s && rfm_names[k].ended < 0) rfm_names[k].ended = cycle;
    rfm_name[s] = -1;
  endfunction

  // An RFMSB outside a list run serves the named index, unless the controller may already hold
  // that index back behind an owed refresh
  static function void rfm_name_check(int s, cmb_slot_t slot);
    if (slot.cmd != CMD_RFMSB || list_on() || rfm_name[s] < 0 || !rfm_name_sure[s]) return;
    rfm_name_checked++;
    if (int'(slot.ba) != rfm_name[s] && !rfm_held_index[s][rfm_name[s]])
      slot_error($sformatf("sc%0d RFMSB %0d in cycle %0d, while the request names index %0d from cycle %0d",
                           s, slot.ba, cycle, rfm_name[s], rfm_name_since[s]));
  endfunction

  // The name ends at a REF or RFM that covers it, when the next refresh is owed and covers it
  // (by the model's debt, which is the later one), at SRE, at a threshold write, and when
  // RFM_SAME_BANK is cleared. A request raised with no name names the lowest index with a bank at
  // RFM_THRESH that no urgent refresh holds back.
  static function void rfm_bound_name(int s);
    int index;
    index = rfm_name[s];
    if (index >= 0 && (maint_all[s] || maint_refsb[s][index] || maint_rfmsb[s][index] || rfm_name_owed[s]
                       || rfm_sre_now[s] || rfm_thresh_written || rfm_same_bank_cleared || !rh_rfm_same_bank))
      rfm_name_end(s);
    if (rfm_name[s] >= 0 || !rh_rfm_same_bank || rh_rfm_thresh == 0 || rfm_self_refresh[s]
        || rfm_thresh_written || maint_now[s])
      return;
    for (int b = 0; b < NumBanks; b++) begin
      index = b % 4;
      if (!rfm_cond_pre[s][b] || rfm_held_index[s][index]) continue;
      if (rfm_name[s] < 0 || index < rfm_name[s]) rfm_name[s] = index;
    end
    if (rfm_name[s] < 0) return;
    rfm_name_since[s] = cycle;
    rfm_name_sure[s] = rfm_urgent_ref[s] == rfm_urgent_plain[s];
    if (rfm_ended_on) begin
      rfm_name_t named;
      named.sc = s;
      named.index = rfm_name[s];
      named.since = cycle;
      named.ended = -1;
      rfm_names.push_back(named);
    end
  endfunction

  // Requested indices as the cycle's commands find them, the stretches, then the walk step of a
  // cycle with no ACT. A threshold write owes its 32 steps from the cycle after the write.
  static function void rfm_bound_end(int s, bit act_now);
    for (int i = 0; i < 4; i++) rfm_requested[s][i] = -1;
    for (int b = 0; b < NumBanks; b++)
      if (rfm_start[s][b] >= 0 && (rfm_requested[s][b%4] < 0 || rfm_first[s][b] < rfm_requested[s][b%4]))
        rfm_requested[s][b%4] = rfm_first[s][b];
    if (rfm_name[s] >= 0
        && (rfm_requested[s][rfm_name[s]] < 0 || rfm_name_since[s] < rfm_requested[s][rfm_name[s]]))
      rfm_requested[s][rfm_name[s]] = rfm_name_since[s];
    for (int b = 0; b < NumBanks; b++) rfm_bound_bank(s, b);
    rfm_bound_name(s);
    if (rfm_name[s] >= 0)
      for (int b = 0; b < NumBanks; b++)
        if (rfm_start[s][b] >= 0 && !rfm_named_in[s][b][rfm_name[s]]) begin
          longint deadline;
          rfm_named_in[s][b][rfm_name[s]] = 1'b1;
          deadline = rfm_bound_deadline(s, b, rfm_start[s][b], rfm_banks[s][b]);
          if (deadline > rfm_deadline[s][b]) rfm_deadline[s][b] = deadline;
        end
    if (maint_now[s]) begin
      rfm_last_maint[s] = cycle;
      rfm_last_all[s] = maint_all[s];
      for (int i = 0; i < 4; i++) rfm_last_index[s][i] = maint_refsb[s][i] || maint_rfmsb[s][i];
    end
    if (!act_now && rfm_walk_owed[s] > 0) rfm_walk_owed[s]--;
    if (rfm_thresh_written) rfm_walk_owed[s] += 32;
    rfm_urgent_prev[s] = rfm_urgent_plain[s];
  endfunction

  static function void rfm_monitor_sc(int s);
    int debt;
    bit refsb_now;
    bit act_now;
    debt = dimm_debt(s);
    if (debt > 0) begin
      if (debt_owed_since[s] < 0) debt_owed_since[s] = cycle;
    end else debt_owed_since[s] = -1;
    refsb_now = 1'b0;
    act_now = 1'b0;
    if (!rst_n) begin
      rfm_bound_reset(s);
      return;
    end
    rfm_bound_begin(s);
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      int unsigned bank;
      longint tck;
      slot = phy_slot[s][k];
      if (slot.valid !== 1'b1) continue;
      bank = 32'({slot.bg, slot.ba});
      tck = cycle * SlotsPerCycle + k;
      if ((slot.cmd == CMD_ACT || slot.cmd == CMD_RD || slot.cmd == CMD_WR) && tck < refsb_until[s]
          && bank % 4 != refsb_index[s])
        beside_refsb[s]++;
      rfm_bound_command(s, slot);
      if (slot.cmd inside {CMD_RD, CMD_WR, CMD_PRE}) begin
        rfm_fresh[s][bank] = 1'b0;
        if (use_time[s][bank] < 0) use_time[s][bank] = cycle;
      end
      if (slot.cmd inside {CMD_PREA, CMD_PRESB})
        for (int b = 0; b < NumBanks; b++)
          if (slot.cmd == CMD_PREA || b % 4 == int'(slot.ba)) begin
            rfm_fresh[s][b] = 1'b0;
            if (use_time[s][b] < 0) use_time[s][b] = cycle;
          end
      case (slot.cmd)
        CMD_ACT: begin
          act_now = 1'b1;
          rfm_fresh[s][bank] = rh_rfm_thresh != 0 && slot_count[s][bank] + 1 == rh_rfm_thresh;
          if (slot_count[s][bank] < 511) slot_count[s][bank]++;
          if (slot_count[s][bank] > slot_count_max[s][bank]) slot_count_max[s][bank] = slot_count[s][bank];
          act_time[s][bank] = cycle;
          act_row[s][bank] = 32'(slot.addr);
          use_time[s][bank] = -1;
          if (rh_rfm_thresh != 0 && slot_count[s][bank] == rh_rfm_thresh && debt > 0
              && covers(!ref_same_bank_mode, 32'(refsb_next[s]), bank))
            owed_refresh_met_rfm++;
        end
        CMD_WR: begin
          if (wr_log_on) wr_log[s].push_back(cycle);
          if (wr_run_on) begin
            window_wr[s]++;
            wr_run[s]++;
            if (wr_run[s] > wr_run_max[s]) wr_run_max[s] = wr_run[s];
          end
        end
        CMD_RD: begin
          if (wr_run_on) window_rd[s]++;
          wr_run[s] = 0;
          if (col_stats_on && col_last_rd[s] >= 0) begin
            col_pairs++;
            if (col_last_bg[s] == int'(slot.bg)) col_pairs_same_bg++;
            else if (tck - col_last_rd[s] == longint'(cfg.tim[6])) col_pairs_ccd_s++;
          end
          col_last_rd[s] = tck;
          col_last_bg[s] = int'(slot.bg);
        end
        CMD_REFAB: begin
          refab_seen[s]++;
          last_refresh_time[s] = cycle;
          refsb_next[s] = 0;
          lower_counts(s, 1'b1, 0, rh_ref_dec);
        end
        CMD_REFSB: begin
          refsb_now = 1'b1;
          refsb_seen[s]++;
          last_refresh_time[s] = cycle;
          if (!ref_same_bank_mode) slot_error($sformatf("sc%0d REFSB in all-bank mode", s));
          if (int'(slot.ba) != refsb_next[s] || slot.bg != 0)
            slot_error($sformatf("sc%0d REFSB bg%0d ba%0d in cycle %0d, expected bg0 ba%0d", s,
                                 slot.bg, slot.ba, cycle, refsb_next[s]));
          refsb_next[s] = (int'(slot.ba) + 1) % 4;
          refsb_until[s] = tck + longint'(cfg.tim[14]);
          refsb_index[s] = int'(slot.ba);
          lower_counts(s, 1'b0, 32'(slot.ba), rh_ref_dec);
        end
        CMD_RFMAB, CMD_RFMSB: begin
          rfm_seen[s]++;
          last_rfm_time[s] = cycle;
          check_rfm(s, slot);
          rfm_name_check(s, slot);
          lower_counts(s, slot.cmd == CMD_RFMAB, 32'(slot.ba), rh_rfm_dec);
        end
        default: ;
      endcase
    end
    if (refsb_now && act_now) act_with_refsb[s]++;
    rfm_bound_end(s, act_now);
  endfunction

endclass

initial begin
  for (int s = 0; s < NumSc; s++) begin
    for (int b = 0; b < NumBanks; b++) begin
      slot_count[s][b] = 0;
      slot_count_max[s][b] = 0;
      act_time[s][b] = -1;
      act_row[s][b] = 0;
      use_time[s][b] = -1;
    end
    refsb_next[s] = 0;
    refab_seen[s] = 0;
    refsb_seen[s] = 0;
    rfm_seen[s] = 0;
    last_refresh_time[s] = -1;
    last_rfm_time[s] = -1;
    refsb_until[s] = -1;
    refsb_index[s] = 0;
    beside_refsb[s] = 0;
    act_with_refsb[s] = 0;
    debt_owed_since[s] = -1;
    col_last_rd[s] = -1;
    col_last_bg[s] = -1;
    wr_run[s] = 0;
    wr_run_max[s] = 0;
    window_rd[s] = 0;
    window_wr[s] = 0;
    cmb_slot_monitor::rfm_bound_reset(s);
  end
end

final
  if (rfm_bound_judged > 0)
    $display("RFM bound: %0d stretches judged, %0d of them begun at the end of a list run or power-state exit, slowest served in %0d cycles, %0d RFMSB checked against the named index",
             rfm_bound_judged, rfm_bound_restarted, rfm_bound_worst, rfm_name_checked);

always begin
  @(negedge clk);
  #0.05;
  if (rst_n) cmb_slot_monitor::rfm_bound_cycle();
  for (int s = 0; s < NumSc; s++) cmb_slot_monitor::rfm_monitor_sc(s);
  rfm_thresh_written = 1'b0;
end

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------

// Refresh mode and limits. REF_EN is cleared while the mode changes, and the DIMM model starts
// counting the debt again with it.
task automatic program_refresh_mode(bit same_bank, int unsigned interval, int unsigned postpone,
                                    int unsigned pullin);
  apb.write(RegRefresh, ((cfg.ref_postpone & 15) << 4) | ((cfg.ref_pullin & 15) << 8)
            | (ref_same_bank_mode << 1));
  apb.write(RegRefresh, ((postpone & 15) << 4) | ((pullin & 15) << 8) | (same_bank << 1));
  apb.write(RegRefInterval, interval);
  cfg.ref_enable = 1'b1;
  cfg.ref_interval = interval;
  cfg.ref_postpone = postpone;
  cfg.ref_pullin = pullin;
  ref_same_bank_mode = same_bank;
  dimm_param("REF_CHECK", 0);
  dimm_param("REF_SAME_BANK", same_bank);
  dimm_param("REFI", interval);
  dimm_param("POSTPONE", postpone);
  apb.write(RegRefresh, 1 | (same_bank << 1) | ((postpone & 15) << 4) | ((pullin & 15) << 8));
  dimm_param("REF_CHECK", 1);
endtask

// The DIMM model and the monitor count activations exactly as the controller does from reset,
// where both decrements are zero
function void mirror_row_hammer_reset();
  dimm_param("RH_BLOCK", 0);
  dimm_param("RH_REF_DEC", 0);
  dimm_param("RH_RFM_DEC", 0);
endfunction

// The fields may change only while traffic is disabled, so callers leave the block idle first
task automatic program_row_hammer(int unsigned rfm_thresh, int unsigned block_thresh,
                                  int unsigned ref_dec, int unsigned rfm_dec, bit rfm_same_bank);
  apb.write(RegCtrl, 0);
  apb.wait_idle();
  apb.write(RegRowHammer0, (rfm_thresh & 511) | ((block_thresh & 511) << 16) | (rfm_same_bank << 31));
  apb.write(RegRowHammer1, (ref_dec & 511) | ((rfm_dec & 511) << 16));
  apb.write(RegCtrl, 1);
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

// PAGE: timeout 0 keeps pages open until a miss, refresh or RFM needs the bank
task automatic program_page(int unsigned timeout, int unsigned hit_cap);
  apb.write(RegPage, (timeout & 16'hFFFF) | ((hit_cap & 255) << 16));
endtask

task automatic program_arbiter(int unsigned age_limit, int unsigned window,
                               int unsigned lines[MaxPorts]);
  int unsigned word[2];
  word = '{0, 0};
  for (int p = 0; p < MaxPorts; p++) word[p/4] |= (lines[p] & 255) << (8 * (p % 4));
  apb.write(RegArbAge, age_limit & 10'h3FF);
  apb.write(RegCapLines, word[0]);
  if (NumPorts > 4) apb.write(RegCapLines1, word[1]);
  apb.write(RegCapWindow, window & 12'hFFF);
endtask

function cmb_axi_burst qos_read(int p, longint unsigned line, bit [3:0] qos, bit [7:0] id = 0);
  cmb_axi_burst b;
  b = line_read(p, line, id);
  b.qos = qos;
  return b;
endfunction

function int unsigned bank_of(int unsigned bg, int unsigned ba);
  return bg * 4 + ba;
endfunction

// Lines of one DRAM row in one bank: the row holds 2^col_bits lines
function int unsigned row_lines();
  return 1 << cfg.col_bits;
endfunction

task automatic wait_rd(longint unsigned key, int unsigned max_cycles = 5000);
  int unsigned waited;
  waited = 0;
  while (!mon_rd_time.exists(key) && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
endtask

// ---------------------------------------------------------------------------
// Scheduler
// ---------------------------------------------------------------------------

// Random traffic with reads after writes and writes after writes on a few hot lines from every
// port (the scoreboard judges the data), then a directed check that the scheduler reorders:
// reads of one port to one subchannel, alternating two rows of one bank, leave the PHY in an
// order other than their AR order.
task automatic test_sched_reorder();
  longint unsigned hot[$];
  longint unsigned lines[$];
  cmb_axi_burst reads[$];
  int inversions;
  cfg.set_hashed_map();
  cfg.set_reference_refresh();
  bring_up();
  for (int i = 0; i < 6; i++) hot.push_back(cfg.line_of(i % 2, 2, 1, 17'h60 + i % 3, 4 + i));
  for (int i = 0; i < 6; i++) hot.push_back(cfg.line_of(i % 2, i, i % 4, 17'h61, 9));
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].hot_line = hot;
    master[p].pct_hot = 60;
    master[p].addr_lo = 64'h3_0000 << 6;
    master[p].addr_hi = 64'h3_4000 << 6;
    master[p].id_count = 4;
    master[p].pct_long = 4;
    master[p].pct_partial_strb = 40;
  end
  backpressure(10, 80);
  random_traffic(Edge ? 900 : 1600, 50);
  drain();
  backpressure(0, 100);
  foreach (hot[i]) send(i % NumPorts, line_read(i % NumPorts, hot[i], 8'(i)));
  drain();

  // Reordering, observed on the PHY
  program_page(0, 8);
  for (int i = 0; i < 24; i++) lines.push_back(cfg.line_of(0, 2, 1, (i % 2) ? 17'h71 : 17'h70, i));
  foreach (lines[i]) begin
    cmb_axi_burst b;
    b = line_read(0, lines[i], 8'(i));
    reads.push_back(b);
    send(0, b);
  end
  drain();
  inversions = 0;
  foreach (lines[i])
  for (int j = i + 1; j < lines.size(); j++)
  if (mon_rd_time[cfg.line_key(lines[j])] < mon_rd_time[cfg.line_key(lines[i])]) inversions++;
  $display("reads of two rows of one bank: %0d of %0d pairs left the PHY out of AR order",
           inversions, lines.size() * (lines.size() - 1) / 2);
  check(inversions > 0, "no read overtook an older one: the scheduler served one row's misses in AR order");
endtask

// A stream on a map whose bank-group bits sit below the column bits alternates bank groups, so
// read commands on a subchannel follow each other at tCCD_S
task automatic test_sched_bg_stream();
  longint unsigned next_line[MaxPorts];
  real ccd_s_pct;
  cfg.set_reset_map();
  cfg.sc_sel = 0;
  for (int i = 0; i < BgW; i++) cfg.bg_sel[i] = 1 + i;
  for (int i = 0; i < BaW; i++) cfg.ba_sel[i] = 1 + BgW + i;
  for (int i = 0; i < ColLineW; i++) cfg.col_sel[i] = (i < int'(cfg.col_bits)) ? 1 + BgW + BaW + i : 31;
  for (int i = 0; i < RowW; i++) cfg.row_sel[i] = (i < 16) ? 1 + BgW + BaW + cfg.col_bits + i : 31;
  bring_up();
  program_page(0, 8);
  // The streams share row 0 a quarter of the row apart, so they never meet in a bank on two
  // rows within the run
  for (int p = 0; p < int'(NumPorts); p++) next_line[p] = 64'd2048 * p;
  for (int c = 0; c < 4000; c++) begin
    if (c == 1000) col_stats_on = 1'b1;
    for (int p = 0; p < int'(NumPorts); p++)
    if (master[p].ar_q.size() < 2) begin
      send(p, master[p].make(1'b0, next_line[p] << 6, 16, 5, BURST_INCR, 8'(p)));
      next_line[p] += 8;
    end
    @(posedge clk);
  end
  col_stats_on = 1'b0;
  ccd_s_pct = col_pairs == 0 ? 0.0 : 100.0 * real'(col_pairs_ccd_s) / real'(col_pairs);
  $display("bank-group stream: %0d read pairs, %0d at tCCD_S in another group (%0.1f%%), %0d in one group",
           col_pairs, col_pairs_ccd_s, ccd_s_pct, col_pairs_same_bg);
  // Four ports offer one line per cycle per subchannel in the server build only
  if (!Edge) check(ccd_s_pct >= 80.0, $sformatf("only %0.1f%% of read pairs at tCCD_S", ccd_s_pct));
  check(col_pairs > 1000, "too few reads seen on the PHY");
  drain();
endtask

// Ready reads of the watermark test, per subchannel and cycle, from the ports and the slots.
// The testbench cannot see a read enter its queue, so a line counts as queued ReadyGrace cycles
// after it may go: after its AR handshake and after the line ReturnSlots ahead of it in the
// same port has returned its last R beat. ReadyGrace is the idle read's bound from AR to its RD.
// A line with a write to it accepted at AW and not yet on the slots counts as not ready.
localparam int unsigned ReadyGrace = 10;
localparam int unsigned ReturnSlots = 32;

bit              ready_on = 1'b0;
int unsigned     ready_cap = 0;
cmb_axi_burst    ready_reads[$];
cmb_axi_burst    ready_writes_new[$];
int              ready_write_open[longint unsigned];

// Read bursts of each port in AR order, as indices into ready_reads
int              ready_port_bursts[MaxPorts][$];
int              ready_port_seen[MaxPorts];

// Read lines in the order their handshakes were seen, with the cycle each returned its last R
// beat (-1 before), and each port's lines in AR order. Every port reads with one ID, so its
// lines return in AR order.
int              ready_line_burst[$];
int              ready_line_piece[$];
longint unsigned ready_line_keys[$];
int              ready_line_seq[$];
longint          ready_line_done[$];
int              ready_port_lines[MaxPorts][$];
int              ready_port_done[MaxPorts];

// Lines not yet served by a RD
int              ready_open[$];

bit              ready_now[NumSc];
int              ready_witness[NumSc];
int unsigned     ready_run[NumSc];
longint          ready_run_start[NumSc];
int unsigned     ready_run_max[NumSc];
int unsigned     ready_stretch[NumSc];
int unsigned     ready_stretch_max[NumSc];
longint          ready_cycles[NumSc];
int unsigned     ready_reports = 0;

// Read batches after a write batch that ended at its cap. The scheduler picks a CAS about two
// cycles before it is on the slots, so we judge each cycle t PickLead cycles late. A read counts
// as ready in t only if its RD comes PickLead or more cycles after t, and a WR counts against
// the write queue level in t if it is on the slots within PickLead cycles after t. The level
// has a lower bound from the B responses, which follow the insertion of a burst's last line.
localparam int unsigned PickLead = 3;
localparam int unsigned PickHistory = 8;

typedef struct {
  longint at;
  bit     write;
} ready_cas_t;

int unsigned     ready_wq_low = 0;
cmb_axi_burst    ready_writes_acked[$];
longint          ready_wr_last[longint unsigned];
ready_cas_t      ready_cas[NumSc][$];
longint          ready_b_seen[NumSc][$];
longint          ready_b_lines[NumSc];
longint          ready_wr_count[NumSc];
bit              ready_firm[NumSc][PickHistory];
bit              ready_level_ok[NumSc][PickHistory];
int              ready_firm_witness[NumSc][PickHistory];

// Present write run and the read batch after it
int unsigned     batch_wr_count[NumSc];
longint          batch_wr_first[NumSc];
longint          batch_wr_last[NumSc];
bit              batch_wr_firm[NumSc];
bit              batch_wr_level_ok[NumSc];
bit              batch_rd_open[NumSc];
int unsigned     batch_rd_count[NumSc];
longint          batch_rd_first[NumSc];
bit              batch_rd_gap[NumSc];
int unsigned     batch_rd_wr_count[NumSc];
longint          batch_rd_wr_first[NumSc];
longint          batch_rd_wr_last[NumSc];

// Outcomes per subchannel
int unsigned     batch_capped[NumSc];
int unsigned     batch_level_skipped[NumSc];
int unsigned     batch_held[NumSc];
int unsigned     batch_excused[NumSc];
int unsigned     batch_broken[NumSc];
int              batch_rd_min[NumSc];
int unsigned     batch_reports = 0;

function void ready_reset();
  ready_reads.delete();
  ready_writes_new.delete();
  ready_write_open.delete();
  ready_line_burst.delete();
  ready_line_piece.delete();
  ready_line_keys.delete();
  ready_line_seq.delete();
  ready_line_done.delete();
  ready_open.delete();
  for (int p = 0; p < MaxPorts; p++) begin
    ready_port_bursts[p].delete();
    ready_port_seen[p] = 0;
    ready_port_lines[p].delete();
    ready_port_done[p] = 0;
  end
  for (int s = 0; s < NumSc; s++) begin
    ready_now[s] = 1'b0;
    ready_witness[s] = -1;
    ready_run[s] = 0;
    ready_run_start[s] = -1;
    ready_run_max[s] = 0;
    ready_stretch[s] = 0;
    ready_stretch_max[s] = 0;
    ready_cycles[s] = 0;
    ready_cas[s].delete();
    ready_b_seen[s].delete();
    ready_b_lines[s] = 0;
    ready_wr_count[s] = 0;
    for (int k = 0; k < int'(PickHistory); k++) begin
      ready_firm[s][k] = 1'b0;
      ready_level_ok[s][k] = 1'b0;
      ready_firm_witness[s][k] = -1;
    end
    batch_wr_count[s] = 0;
    batch_rd_open[s] = 1'b0;
    batch_capped[s] = 0;
    batch_level_skipped[s] = 0;
    batch_held[s] = 0;
    batch_excused[s] = 0;
    batch_broken[s] = 0;
    batch_rd_min[s] = -1;
  end
  ready_writes_acked.delete();
  ready_wr_last.delete();
  batch_reports = 0;
endfunction

// A read burst of the watermark test, tracked from its AR handshake
function void ready_add_read(cmb_axi_burst b);
  ready_port_bursts[b.port].push_back(ready_reads.size());
  ready_reads.push_back(b);
endfunction

// Cycle from which line n may sit in its queue, or -1 while it waits for a return slot
function longint ready_release(int n);
  longint from;
  int p;
  int ahead;
  from = ready_reads[ready_line_burst[n]].addr_time;
  if (ready_line_seq[n] >= int'(ReturnSlots)) begin
    p = ready_reads[ready_line_burst[n]].port;
    ahead = ready_port_lines[p][ready_line_seq[n]-ReturnSlots];
    if (ready_line_done[ahead] < 0) return -1;
    if (ready_line_done[ahead] > from) from = ready_line_done[ahead];
  end
  return from;
endfunction

function void ready_report(int s);
  int n;
  cmb_axi_burst b;
  ready_reports++;
  if (ready_reports > 10) return;
  n = ready_witness[s];
  b = ready_reads[ready_line_burst[n]];
  $display("[%0t] READY RUN: seed %0d, sc%0d, %0d WR from cycle %0d to %0d with no RD, STARVE_CAP %0d; read line 0x%0h (AR cycle %0d, may go from cycle %0d) was queued all along, no write to it open",
           $time, seed, s, ready_run[s], ready_run_start[s], cycle, ready_cap,
           b.piece_line[ready_line_piece[n]], b.addr_time, ready_release(n));
endfunction

function void ready_step();
  // Handshakes and returns of the last edge, port by port
  for (int p = 0; p < MaxPorts; p++) begin
    while (ready_port_seen[p] < ready_port_bursts[p].size()) begin
      int r;
      r = ready_port_bursts[p][ready_port_seen[p]];
      if (ready_reads[r].addr_time < 0) break;
      foreach (ready_reads[r].piece_line[k]) begin
        ready_open.push_back(ready_line_burst.size());
        ready_port_lines[p].push_back(ready_line_burst.size());
        ready_line_seq.push_back(ready_port_lines[p].size() - 1);
        ready_line_burst.push_back(r);
        ready_line_piece.push_back(k);
        ready_line_keys.push_back(cfg.line_key(ready_reads[r].piece_line[k]));
        ready_line_done.push_back(-1);
      end
      ready_port_seen[p]++;
    end
    while (ready_port_done[p] < ready_port_lines[p].size()) begin
      cmb_axi_burst b;
      int n;
      n = ready_port_lines[p][ready_port_done[p]];
      b = ready_reads[ready_line_burst[n]];
      if (b.r_seen <= b.piece_last_beat[ready_line_piece[n]]) break;
      ready_line_done[n] = cycle;
      ready_port_done[p]++;
    end
  end
  for (int i = ready_writes_new.size() - 1; i >= 0; i--) begin
    if (ready_writes_new[i].addr_time < 0) continue;
    foreach (ready_writes_new[i].wline[k]) begin
      longint unsigned key;
      key = cfg.line_key(ready_writes_new[i].wline[k]);
      if (!ready_write_open.exists(key)) ready_write_open[key] = 0;
      ready_write_open[key]++;
    end
    ready_writes_acked.push_back(ready_writes_new[i]);
    ready_writes_new.delete(i);
  end

  // Ready reads as the cycle starts
  for (int s = 0; s < NumSc; s++) begin
    ready_now[s] = 1'b0;
    ready_witness[s] = -1;
  end
  foreach (ready_open[i]) begin
    longint unsigned key;
    longint from;
    int s;
    key = ready_line_keys[ready_open[i]];
    s = int'(key >> 40);
    from = ready_release(ready_open[i]);
    if (ready_now[s] || from < 0 || from + ReadyGrace > cycle) continue;
    if (ready_write_open.exists(key) && ready_write_open[key] > 0) continue;
    ready_now[s] = 1'b1;
    ready_witness[s] = ready_open[i];
  end

  ready_firm_step(cycle - PickLead);

  // WR runs inside the stretches with a ready read
  for (int s = 0; s < NumSc; s++) begin
    if (ready_now[s]) begin
      ready_cycles[s]++;
      ready_stretch[s]++;
      if (ready_stretch[s] > ready_stretch_max[s]) ready_stretch_max[s] = ready_stretch[s];
    end else begin
      ready_stretch[s] = 0;
      ready_run[s] = 0;
    end
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      longint unsigned key;
      slot = phy_slot[s][k];
      if (slot.valid !== 1'b1 || !(slot.cmd inside {CMD_RD, CMD_WR})) continue;
      key = cmb_tb_cfg::dram_key(s, slot.bg, slot.ba, mon_row[s][{slot.bg, slot.ba}], slot.addr[10:4]);
      ready_cas[s].push_back('{at: cycle, write: slot.cmd == CMD_WR});
      if (slot.cmd == CMD_WR) begin
        ready_wr_count[s]++;
        ready_wr_last[key] = cycle;
      end
      if (slot.cmd == CMD_RD) begin
        ready_run[s] = 0;
        for (int i = 0; i < ready_open.size(); i++)
        if (ready_line_keys[ready_open[i]] == key) begin
          ready_open.delete(i);
          break;
        end
      end else begin
        if (ready_write_open.exists(key) && ready_write_open[key] > 0) ready_write_open[key]--;
        if (!ready_now[s]) continue;
        if (ready_run[s] == 0) ready_run_start[s] = cycle;
        ready_run[s]++;
        if (ready_run[s] > ready_run_max[s]) ready_run_max[s] = ready_run[s];
        if (ready_run[s] == ready_cap + 3) ready_report(s);
      end
    end
  end

  ready_level_step(cycle - PickLead);
  for (int s = 0; s < NumSc; s++) batch_step(s, cycle - PickLead);
endfunction

// A read ready in cycle t, called PickLead cycles later: queued by t, its RD not before this
// cycle, and no write to its line open since PickLead cycles before t
function void ready_firm_step(longint t);
  int k;
  k = int'(t % PickHistory);
  for (int s = 0; s < NumSc; s++) begin
    ready_firm[s][k] = 1'b0;
    ready_firm_witness[s][k] = -1;
  end
  foreach (ready_open[i]) begin
    longint unsigned key;
    longint from;
    int s;
    key = ready_line_keys[ready_open[i]];
    s = int'(key >> 40);
    if (ready_firm[s][k]) continue;
    from = ready_release(ready_open[i]);
    if (from < 0 || from + ReadyGrace > t) continue;
    if (ready_write_open.exists(key) && ready_write_open[key] > 0) continue;
    if (ready_wr_last.exists(key) && ready_wr_last[key] + PickLead > t) continue;
    ready_firm[s][k] = 1'b1;
    ready_firm_witness[s][k] = ready_open[i];
  end
endfunction

// Lower bound of the write queue level in cycle t: lines whose B was seen by t, less every
// WR on the slots up to this cycle
function void ready_level_step(longint t);
  int k;
  k = int'(t % PickHistory);
  for (int i = ready_writes_acked.size() - 1; i >= 0; i--) begin
    if (ready_writes_acked[i].b_time < 0) continue;
    foreach (ready_writes_acked[i].wline[n])
      ready_b_seen[int'(cfg.line_key(ready_writes_acked[i].wline[n]) >> 40)].push_back(cycle);
    ready_writes_acked.delete(i);
  end
  for (int s = 0; s < NumSc; s++) begin
    while (ready_b_seen[s].size() > 0 && ready_b_seen[s][0] <= t) begin
      void'(ready_b_seen[s].pop_front());
      ready_b_lines[s]++;
    end
    ready_level_ok[s][k] = ready_b_lines[s] - ready_wr_count[s] > longint'(ready_wq_low);
  end
endfunction

// CAS commands of cycle t, then cycle t into the open write run and read batch
function void batch_step(int s, longint t);
  int k;
  k = int'(t % PickHistory);
  while (ready_cas[s].size() > 0 && ready_cas[s][0].at <= t) begin
    ready_cas_t cas;
    cas = ready_cas[s].pop_front();
    if (cas.write) batch_write(s, cas.at);
    else batch_read(s, cas.at);
  end
  if (batch_wr_count[s] > 0) begin
    batch_wr_firm[s] &= ready_firm[s][k];
    batch_wr_level_ok[s] &= ready_level_ok[s][k];
  end
  if (batch_rd_open[s] && !ready_firm[s][k]) batch_rd_gap[s] = 1'b1;
endfunction

function void batch_write(int s, longint w);
  if (batch_rd_open[s]) begin
    batch_rd_open[s] = 1'b0;
    if (batch_rd_count[s] >= ready_cap) batch_held[s]++;
    else if (batch_rd_gap[s]) batch_excused[s]++;
    else begin
      batch_broken[s]++;
      batch_report(s, w);
    end
    if (!batch_rd_gap[s] && (batch_rd_min[s] < 0 || int'(batch_rd_count[s]) < batch_rd_min[s]))
      batch_rd_min[s] = int'(batch_rd_count[s]);
  end

  // A run starts with a read ready in the PickLead cycles before its first WR
  if (batch_wr_count[s] == 0) begin
    batch_wr_first[s] = w;
    batch_wr_firm[s] = 1'b1;
    batch_wr_level_ok[s] = 1'b1;
    for (longint u = w - PickLead; u < w; u++) begin
      batch_wr_firm[s] &= ready_firm[s][int'(u % PickHistory)];
      batch_wr_level_ok[s] &= ready_level_ok[s][int'(u % PickHistory)];
    end
  end
  batch_wr_count[s]++;
  batch_wr_last[s] = w;
endfunction

function void batch_read(int s, longint r);
  if (batch_rd_open[s]) begin
    batch_rd_count[s]++;
    return;
  end
  if (batch_wr_count[s] >= ready_cap && batch_wr_firm[s]) begin
    if (!batch_wr_level_ok[s]) batch_level_skipped[s]++;
    else begin
      batch_capped[s]++;
      batch_rd_open[s] = 1'b1;
      batch_rd_count[s] = 1;
      batch_rd_first[s] = r;
      batch_rd_gap[s] = 1'b0;
      batch_rd_wr_count[s] = batch_wr_count[s];
      batch_rd_wr_first[s] = batch_wr_first[s];
      batch_rd_wr_last[s] = batch_wr_last[s];
    end
  end
  batch_wr_count[s] = 0;
endfunction

function void batch_report(int s, longint w);
  int n;
  cmb_axi_burst b;
  batch_reports++;
  if (batch_reports > 10) return;
  n = ready_firm_witness[s][int'((w - 1) % PickHistory)];
  b = ready_reads[ready_line_burst[n]];
  $display("[%0t] READ BATCH SHORT: seed %0d, sc%0d, %0d WR from cycle %0d to %0d with a read ready throughout, then %0d RD from cycle %0d before the WR of cycle %0d, STARVE_CAP %0d; a read was ready in every cycle up to %0d, read line 0x%0h (AR cycle %0d) in the last",
           $time, seed, s, batch_rd_wr_count[s], batch_rd_wr_first[s], batch_rd_wr_last[s],
           batch_rd_count[s], batch_rd_first[s], w, ready_cap, w - 1,
           b.piece_line[ready_line_piece[n]], b.addr_time);
endfunction

always begin
  @(negedge clk);
  #0.06;
  if (ready_on && rst_n) ready_step();
end

// The write queue reaches its high watermark while one port keeps a top-QoS read stream
// going, as in watermark_qos. While a read stays ready on a subchannel, a write batch places
// at most STARVE_CAP + 2 WR, and after a write batch ended at its cap the reads place at least
// STARVE_CAP RD before the next WR. The reads' share of the data bus is reported.
// A read stream of one ID returns in order, so each stream stays on the two subchannels of
// one channel, as in the server build. The two-channel build runs one stream per channel,
// port 0 on channel 0 and port 1 on channel 1 by the channel bit of the reset map, with the
// same read and write load per subchannel as the server build.
task automatic test_sched_watermark_share();
  // The edge build's 16-entry write queue drains to WQ_LOW long before 32 WR, so the edge build
  // gets a cap that its write batches reach
  localparam int unsigned StarveCap = Edge ? 6 : 32;
  localparam int unsigned WqHigh = Edge ? 12 : 24;
  localparam int unsigned WqLow = Edge ? 2 : 8;
  localparam int unsigned ReadPorts = NumSc / 2;
  longint unsigned next_line[ReadPorts];
  int unsigned reads_start[ReadPorts];
  int unsigned reads_done;
  int unsigned writes_start;
  int unsigned writes_done;
  longint window_reads;
  longint window_writes;
  string runs;
  real read_share;
  cfg.set_reference_refresh();
  bring_up();
  apb.write(RegSched, WqHigh | (WqLow << 8) | (StarveCap << 16));
  for (int p = 0; p < int'(ReadPorts); p++) next_line[p] = 64'h8_0000 + 2 * p;
  ready_reset();
  ready_cap = StarveCap;
  ready_wq_low = WqLow;
  ready_on = 1'b1;
  for (int c = 0; c < 8000; c++) begin
    if (c == 4000) begin
      for (int p = 0; p < int'(ReadPorts); p++) reads_start[p] = sb.rd_done[p];
      writes_start = 0;
      for (int p = ReadPorts; p < int'(NumPorts); p++) writes_start += sb.b_count[p];
      wr_run_on = 1'b1;
    end
    for (int p = 0; p < int'(ReadPorts); p++)
    if (master[p].ar_q.size() < 2) begin
      cmb_axi_burst b;
      b = line_read(p, next_line[p], 8'h1, 2);
      b.qos = 4'hF;
      send(p, b);
      ready_add_read(b);
      next_line[p] += 2 * ReadPorts;
    end
    for (int p = ReadPorts; p < int'(NumPorts); p++)
    if (master[p].aw_q.size() < 4) begin
      cmb_axi_burst b;
      b = line_write(p, {test_rng.next(), test_rng.next()} % 64'h10_0000, 8'(p));
      b.qos = 4'h0;
      send(p, b);
      ready_writes_new.push_back(b);
    end
    @(posedge clk);
  end
  wr_run_on = 1'b0;
  ready_on = 1'b0;
  reads_done = 0;
  for (int p = 0; p < int'(ReadPorts); p++) reads_done += sb.rd_done[p] - reads_start[p];
  writes_done = 0;
  for (int p = ReadPorts; p < int'(NumPorts); p++) writes_done += sb.b_count[p];
  writes_done -= writes_start;
  window_reads = 0;
  window_writes = 0;
  runs = "";
  for (int s = 0; s < NumSc; s++) begin
    window_reads += window_rd[s];
    window_writes += window_wr[s];
    runs = {runs, (s == 0) ? "" : (s == NumSc - 1) ? " and " : ", ", $sformatf("%0d", wr_run_max[s])};
  end
  read_share = 100.0 * real'(window_reads) / real'(window_reads + window_writes + 1);
  $display("watermark share: %0d read and %0d write bursts done in 4000 cycles, longest write runs %s",
           reads_done, writes_done, runs);
  for (int s = 0; s < NumSc; s++)
  $display("sc%0d: a read ready in %0d of 8000 cycles, longest stretch %0d cycles, longest WR run in it %0d",
           s, ready_cycles[s], ready_stretch_max[s], ready_run_max[s]);
  for (int s = 0; s < NumSc; s++)
  $display("sc%0d: %0d write batches ended at the cap (%0d more not judged, the queue may have reached WQ_LOW), read batches after them: %0d with at least %0d RD, %0d shorter with a cycle of no ready read, %0d shorter with a read ready throughout (fewest RD %0d)",
           s, batch_capped[s], batch_level_skipped[s], batch_held[s], StarveCap, batch_excused[s],
           batch_broken[s], batch_rd_min[s]);
  $display("PERF watermark_share_read_pct_of_cas %0.1f", read_share);
  for (int s = 0; s < NumSc; s++) begin
    check(ready_stretch_max[s] >= StarveCap, $sformatf(
          "scenario not reached: sc%0d never had a read ready for %0d cycles in a row", s, StarveCap));
    check(ready_run_max[s] <= StarveCap + 2, $sformatf(
          "sc%0d placed %0d WR in a row while a read stayed ready, STARVE_CAP %0d", s,
          ready_run_max[s], StarveCap));
    check(batch_held[s] + batch_broken[s] > 0, $sformatf(
          "scenario not reached: sc%0d judged no read batch after a write batch ended at its cap", s));
    check(batch_broken[s] == 0, $sformatf(
          "sc%0d ended %0d read batches after a capped write batch with fewer than %0d RD while a read stayed ready",
          s, batch_broken[s], StarveCap));
  end
  for (int p = 0; p < int'(ReadPorts); p++)
    check(sb.rd_done[p] > reads_start[p], $sformatf("top-QoS read stream of port %0d stalled", p));
  check(writes_done > 0, "writes starved");
  drain();
endtask

// A read miss waits on a bank that a page-hit stream keeps open. At most HIT_CAP of the hits
// queued after the miss may be served before it.
task automatic test_sched_hit_cap();
  localparam int unsigned HitCap = 4;
  longint unsigned miss;
  longint unsigned hits[$];
  cmb_axi_burst miss_burst;
  cmb_axi_burst hit_burst[$];
  int younger;
  int younger_first;
  longint miss_rd;
  cfg.set_reference_refresh();
  bring_up();
  program_page(0, HitCap);
  for (int round = 0; round < 2; round++) begin
    int bg;
    bg = 3 + round;
    hits.delete();
    hit_burst.delete();
    for (int i = 0; i < 48; i++) hits.push_back(cfg.line_of(0, bg, 2, 17'h50, i % row_lines()));
    miss = cfg.line_of(0, bg, 2, 17'h51, 3);
    // Open the row, then stream hits at QoS 0 and slip in the miss at QoS 15
    send(0, qos_read(0, hits[0], 4'h0));
    drain();
    for (int i = 1; i < 48; i++) begin
      cmb_axi_burst b;
      b = qos_read(0, hits[i], 4'h0, 8'(i));
      hit_burst.push_back(b);
      send(0, b);
      if (i == 16) begin
        miss_burst = qos_read(1 % NumPorts, miss, 4'hF, 8'h80);
        send(1 % NumPorts, miss_burst);
      end
    end
    drain();
    miss_rd = mon_rd_time[cfg.line_key(miss)];
    younger = 0;
    younger_first = 0;
    foreach (hit_burst[i]) begin
      if (hit_burst[i].addr_time <= miss_burst.addr_time) continue;
      younger++;
      if (mon_rd_time[cfg.line_key(hits[i+1])] < miss_rd) younger_first++;
    end
    $display("hit cap %0d: miss AR at %0d, RD at %0d; %0d younger hits, %0d served before it",
             HitCap, miss_burst.addr_time, miss_rd, younger, younger_first);
    check(younger > int'(HitCap) + 4, "scenario not reached: too few hits queued after the miss");
    check(younger_first <= int'(HitCap), $sformatf(
          "%0d hits queued after the miss were served before it, HIT_CAP %0d", younger_first, HitCap));
  end
endtask

// A read stream holds one open row of a bank while a partial write to another row of that bank
// waits for a merge buffer, because two earlier partial writes to other banks hold the buffers
// until their WR. A merge read without a buffer is not ready, so with refresh off and no page
// timeout nothing may close the bank for it, and the stream's row is opened once up to the
// first WR of the subchannel. Once the merge read has a buffer, and until the partial write's
// WR, a ready miss waits on the bank, and the stream's row may be closed and opened again.
// After that WR no miss is left, so every new ACT of the stream's row must follow an ACT of
// another row of the bank.
bit merge_watch_on = 1'b0;
int unsigned merge_acts_stream;
int unsigned merge_acts_other;
int unsigned merge_acts_waiting;
int unsigned merge_reopens_waiting;
int unsigned merge_reopens_miss;
int unsigned merge_reopens_after;
int unsigned merge_stream_rds_waiting;
longint merge_first_wr;
longint merge_rd;
longint merge_wr;
bit merge_p3_in;
longint merge_p3_seen;

task automatic merge_watch(int unsigned bank, int unsigned stream_row);
  longint now;
  logic [RowW-1:0] open_row;
  bit stream_opened;
  bit other_since;
  now = 0;
  open_row = '0;
  stream_opened = 1'b0;
  other_since = 1'b0;
  while (merge_watch_on) begin
    @(negedge clk);
    now++;
    if (merge_p3_in && merge_p3_seen < 0) merge_p3_seen = now;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      string note;
      slot = phy_slot[0][k];
      if (slot.valid !== 1'b1) continue;
      if (slot.cmd == CMD_WR && merge_first_wr < 0) merge_first_wr = now;
      if ((slot.cmd == CMD_REFAB || slot.cmd == CMD_RFMAB)
          || ((slot.cmd == CMD_REFSB || slot.cmd == CMD_RFMSB) && 32'(slot.ba) == bank % 4))
        other_since = 1'b1;
      if (32'({slot.bg, slot.ba}) != bank) continue;
      case (slot.cmd)
        CMD_ACT: begin
          open_row = slot.addr;
          note = "";
          if (32'(slot.addr) == stream_row) begin
            merge_acts_stream++;
            if (merge_first_wr < 0) merge_acts_waiting++;
            if (stream_opened && !other_since) begin
              note = ", the stream's row again with no other row between";
              if (merge_first_wr < 0) merge_reopens_waiting++;
              else if (merge_wr < 0) merge_reopens_miss++;
              else merge_reopens_after++;
            end
            stream_opened = 1'b1;
            other_since = 1'b0;
          end else begin
            merge_acts_other++;
            other_since = 1'b1;
          end
          $display("ACT bg%0d ba%0d row 0x%0h in watch cycle %0d%s", slot.bg, slot.ba, slot.addr, now, note);
        end
        CMD_RD: begin
          if (32'(open_row) != stream_row && merge_rd < 0) merge_rd = now;
          if (32'(open_row) == stream_row && merge_p3_in && merge_rd < 0) merge_stream_rds_waiting++;
        end
        CMD_WR: if (32'(open_row) != stream_row && merge_wr < 0) merge_wr = now;
        default: ;
      endcase
    end
  end
endtask

task automatic test_sched_merge_stream();
  localparam int unsigned HitCap = 4;
  localparam int unsigned StarveCap = 128;
  localparam int unsigned StreamBg = 2;
  localparam int unsigned StreamBa = 3;
  localparam int unsigned StreamBank = StreamBg * 4 + StreamBa;
  localparam int unsigned StreamRow = 17'h2A0;
  localparam int unsigned Reads = 320;
  longint unsigned hold_line[2];
  longint unsigned wait_line;
  cmb_axi_burst wait_write;
  int unsigned dimm_acts;
  bring_up();
  program_page(0, HitCap);
  apb.write(RegSched, (Edge ? 12 : 24) | ((Edge ? 4 : 8) << 8) | (StarveCap << 16));
  dimm_acts = u_dimm0.total_acts(StreamBank);
  merge_acts_stream = 0;
  merge_acts_other = 0;
  merge_acts_waiting = 0;
  merge_reopens_waiting = 0;
  merge_reopens_miss = 0;
  merge_reopens_after = 0;
  merge_stream_rds_waiting = 0;
  merge_first_wr = -1;
  merge_rd = -1;
  merge_wr = -1;
  merge_p3_in = 1'b0;
  merge_p3_seen = -1;
  merge_watch_on = 1'b1;
  fork
    merge_watch(StreamBank, StreamRow);
  join_none

  // Stream through the row's columns from every port
  for (int i = 0; i < int'(Reads); i++)
    send(i % NumPorts, line_read(i % NumPorts, cfg.line_of(0, StreamBg, StreamBa, StreamRow,
                                                           i % row_lines()), 8'(i % 16)));
  wait_cycles(40);

  // Two partial writes to other banks take both merge buffers
  hold_line[0] = cfg.line_of(0, 6, 0, 17'h2B0, 5);
  hold_line[1] = cfg.line_of(0, 7, 1, 17'h2B1, 6);
  for (int i = 0; i < 2; i++)
    send(i % NumPorts, partial_write(i % NumPorts, hold_line[i], 64'h0000_00FF_0000_FF00, 8'h40 + 8'(i)));
  for (int i = 0; i < 2; i++) wait_rd(cfg.line_key(hold_line[i]), 2000);

  // The third one, to another row of the stream's bank, waits for a buffer
  wait_line = cfg.line_of(0, StreamBg, StreamBa, StreamRow + 1, 9);
  wait_write = partial_write(0, wait_line, 64'h00FF_0000_0000_00F0, 8'h42);
  send(0, wait_write);
  while (wait_write.addr_time < 0) @(posedge clk);
  merge_p3_in = 1'b1;
  drain();
  wait_cycles(50);
  merge_watch_on = 1'b0;
  wait_cycles(2);

  dimm_acts = u_dimm0.total_acts(StreamBank) - dimm_acts;
  $display("stream of %0d reads on bg%0d ba%0d row 0x%0h: %0d ACT of the row, %0d of other rows (DIMM model: %0d ACT of the bank)",
           Reads, StreamBg, StreamBa, StreamRow, merge_acts_stream, merge_acts_other, dimm_acts);
  $display("waiting merge read: AW in watch cycle %0d, first WR of sc0 in %0d, its RD in %0d, its write's WR in %0d, %0d stream reads between its AW and its RD",
           merge_p3_seen, merge_first_wr, merge_rd, merge_wr, merge_stream_rds_waiting);
  $display("stream's row opened again with no other row between: %0d while the merge read had no buffer, %0d while the partial write waited, %0d after its WR",
           merge_reopens_waiting, merge_reopens_miss, merge_reopens_after);
  check(mon_rd_time.exists(cfg.line_key(hold_line[0])) && mon_rd_time.exists(cfg.line_key(hold_line[1])),
        "scenario not reached: the merge reads of the buffer-holding writes were not seen");
  check(merge_rd > 0 && merge_first_wr > 0 && merge_rd > merge_first_wr && merge_wr > merge_rd,
        "scenario not reached: the third merge read went before any write freed a buffer");
  check(merge_stream_rds_waiting >= 3 * (HitCap + 3),
        $sformatf("scenario not reached: only %0d stream reads while the merge read waited", merge_stream_rds_waiting));
  check(dimm_acts == merge_acts_stream + merge_acts_other,
        $sformatf("PHY watch counted %0d ACT on the bank, the DIMM model %0d", merge_acts_stream + merge_acts_other, dimm_acts));
  check(merge_acts_waiting == 1 && merge_reopens_waiting == 0, $sformatf(
        "the stream's row was opened %0d times while the merge read had no buffer, where once is allowed",
        merge_acts_waiting));
  check(merge_reopens_after == 0, $sformatf(
        "the stream's row was opened %0d times after the partial write's WR with no other row between",
        merge_reopens_after));
endtask

// ---------------------------------------------------------------------------
// Refresh and row hammer
// ---------------------------------------------------------------------------

// Same-bank refresh at the fine-granularity interval under random traffic: rounds in index
// order, traffic to the other banks during tRFCsb, debt within its limit (DIMM model)
task automatic test_ref_same_bank();
  longint start;
  longint elapsed;
  int unsigned rounds;
  cfg.ref_enable = 1'b0;
  bring_up();
  program_refresh_mode(1'b1, 650, 2, 1);
  start = cycle;
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = 0;
    master[p].addr_hi = 64'h40_0000;
    master[p].pct_long = 5;
  end
  fork
    begin
      random_traffic(Edge ? 1500 : 2600, 40);
      drain();
      wait_cycles(1400);
      status_stop = 1'b1;
    end
    poll_status();
  join
  elapsed = cycle - start;
  for (int s = 0; s < NumSc; s++) begin
    rounds = dimm_refsb_round_count(s);
    $display("sc%0d: %0d REFSB, %0d whole rounds in %0d cycles, %0d commands to other banks during tRFCsb, %0d cycles with ACT and REFSB",
             s, refsb_seen[s], rounds, elapsed, beside_refsb[s], act_with_refsb[s]);
    check(longint'(rounds) + cfg.ref_postpone >= elapsed / 650,
          $sformatf("sc%0d: %0d rounds in %0d cycles", s, rounds, elapsed));
    check(beside_refsb[s] > 0, $sformatf("sc%0d: no traffic to other banks during a REFSB", s));
    check(refab_seen[s] == 0, $sformatf("sc%0d: REFAB sent in same-bank mode", s));
  end
endtask

// Hammer one bank with row misses: RFM at the first threshold (RFMSB, then RFMAB), never past
// the blocking threshold, and with the RFM off the bank blocks at the second threshold until
// refresh lowers its count. Two rows alternate with one read outstanding per row, and a read
// is sent only once the read before it, to the other row, is on the slots. Its row is then
// closed, so every read needs its own ACT whatever the scheduler reorders.
task automatic hammer(int p, int unsigned sc, int unsigned bg, int unsigned ba, int unsigned reads);
  cmb_axi_burst row_read[2];
  longint unsigned previous_key;
  longint previous_sent;
  row_read[0] = null;
  row_read[1] = null;
  previous_key = 0;
  previous_sent = -1;
  for (int i = 0; i < int'(reads); i++) begin
    longint unsigned line;
    int unsigned waited;
    line = cfg.line_of(sc, bg, ba, 17'h100 + i % 2, i % row_lines());
    waited = 0;
    while (waited < 20_000 && ((row_read[i%2] != null && row_read[i%2].r_seen < row_read[i%2].beats)
           || (previous_sent >= 0 && !(mon_rd_time.exists(previous_key)
                                       && mon_rd_time[previous_key] >= previous_sent)))) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20_000, $sformatf("hammer read %0d held back for %0d cycles", i, waited));
    row_read[i%2] = line_read(p, line, 8'(i % 2));
    previous_key = cfg.line_key(line);
    previous_sent = cycle;
    send(p, row_read[i%2]);
  end
endtask

task automatic test_rh_rfm_block();
  int unsigned bank;
  longint rfm_before;
  int unsigned judged_before;
  mirror_row_hammer_reset();
  cfg.set_reference_refresh();
  bring_up();
  program_page(0, 8);
  bank = bank_of(5, 1);

  // RFMSB at 12, blocking at 20
  program_row_hammer(12, 20, 4, 8, 1'b1);
  judged_before = rfm_bound_judged;
  hammer(0, 0, 5, 1, 120);
  drain();
  wait_cycles(200);
  $display("RFMSB phase: %0d RFM on sc0, highest count %0d, %0d RFM requests judged, slowest served in %0d cycles",
           rfm_seen[0], slot_count_max[0][bank], rfm_bound_judged - judged_before, rfm_bound_worst);
  check(rfm_seen[0] >= 8, $sformatf("only %0d RFM for 120 activations at threshold 12", rfm_seen[0]));
  check(rfm_bound_judged > judged_before, "scenario not reached: no RFM request judged against its bound");
  check(slot_count_max[0][bank] >= 12, "count never reached RFM_THRESH");
  check(u_dimm0.command_count(CMD_RFMAB) == 0, "RFMAB sent with RFM_SAME_BANK set");

  // RFMAB on the other subchannel
  program_row_hammer(12, 20, 4, 8, 1'b0);
  rfm_before = rfm_seen[1];
  judged_before = rfm_bound_judged;
  hammer(0, 1, 2, 3, 80);
  drain();
  wait_cycles(200);
  $display("RFMAB phase: %0d RFM on sc1, %0d RFM requests judged, slowest served in %0d cycles",
           rfm_seen[1] - rfm_before, rfm_bound_judged - judged_before, rfm_bound_worst);
  check(rfm_seen[1] - rfm_before >= 5, $sformatf("only %0d RFMAB on sc1", rfm_seen[1] - rfm_before));
  check(rfm_bound_judged > judged_before, "scenario not reached: no RFMAB request judged against its bound");
  check(u_dimm1.command_count(CMD_RFMSB) == 0, "RFMSB sent with RFM_SAME_BANK clear");

  // RFM off: the bank stops at BLOCK_THRESH until refreshes take 8 off
  for (int b = 0; b < NumBanks; b++) slot_count_max[0][b] = slot_count[0][b];
  program_row_hammer(0, 16, 8, 0, 1'b0);
  rfm_before = rfm_seen[0];
  hammer(0, 0, 5, 1, 40);
  drain(60_000);
  $display("blocking phase: highest count %0d, %0d REFAB", slot_count_max[0][bank], refab_seen[0]);
  check(slot_count_max[0][bank] == 16, $sformatf("highest count %0d, blocking threshold 16",
                                                 slot_count_max[0][bank]));
  check(rfm_seen[0] == rfm_before, "RFM sent with RFM_THRESH 0");
endtask

// One read outstanding at a time, alternating two rows of one bank, so every read needs its own
// ACT whatever the scheduler reorders and the ACTs come at least a row cycle apart
task automatic hammer_serial(int p, int unsigned sc, int unsigned bg, int unsigned ba,
                             int unsigned reads);
  for (int i = 0; i < int'(reads); i++) begin
    send(p, line_read(p, cfg.line_of(sc, bg, ba, 17'h140 + i % 2, i % row_lines()), 8'h2));
    drain(20_000);
  end
endtask

// An RFM request stops new ACTs to its bank within three cycles, so under serial ACTs the count
// reaches RFM_THRESH and never passes it, and enough RFMs go out to pay for every ACT beyond it
task automatic rfm_hammer_phase(int unsigned sc, int unsigned bg, int unsigned ba, bit same_bank,
                                int unsigned reads);
  localparam int unsigned RfmThresh = 12;
  localparam int unsigned RefDec = 4;
  localparam int unsigned RfmDec = 8;
  int unsigned bank;
  int unsigned acts;
  int unsigned rfms;
  int unsigned wrong_rfms;
  int unsigned refs;
  int unsigned peak;
  int unsigned acts_before;
  int unsigned rfms_before;
  int unsigned wrong_before;
  longint refs_before;
  int unsigned judged_before;
  cmb_cmd_e rfm_cmd;
  cmb_cmd_e other_cmd;
  bank = bank_of(bg, ba);
  rfm_cmd = same_bank ? CMD_RFMSB : CMD_RFMAB;
  other_cmd = same_bank ? CMD_RFMAB : CMD_RFMSB;
  program_row_hammer(RfmThresh, 20, RefDec, RfmDec, same_bank);
  acts_before = dimm_total_acts(sc, bank);
  rfms_before = dimm_command_count(sc, rfm_cmd);
  wrong_before = dimm_command_count(sc, other_cmd);
  refs_before = refab_seen[sc] + refsb_seen[sc];
  judged_before = rfm_bound_judged;
  hammer_serial(0, sc, bg, ba, reads);
  wait_cycles(100);
  acts = (dimm_total_acts(sc, bank)) - acts_before;
  rfms = (dimm_command_count(sc, rfm_cmd)) - rfms_before;
  wrong_rfms = (dimm_command_count(sc, other_cmd))
      - wrong_before;
  refs = int'(refab_seen[sc] + refsb_seen[sc] - refs_before);
  peak = dimm_max_act_count(sc, bank);
  $display("sc%0d bg%0d ba%0d, %s: %0d reads, %0d ACT, %0d RFM, %0d refreshes, highest count %0d (RFM_THRESH %0d), %0d RFM requests judged",
           sc, bg, ba, same_bank ? "RFMSB" : "RFMAB", reads, acts, rfms, refs, peak, RfmThresh,
           rfm_bound_judged - judged_before);
  check(acts >= reads, $sformatf("scenario not reached: %0d ACT for %0d reads", acts, reads));
  check(peak == RfmThresh, $sformatf("highest activation count %0d, RFM_THRESH %0d", peak, RfmThresh));
  check(rfms * RfmDec + refs * RefDec + RfmThresh >= acts, $sformatf(
        "%0d RFM and %0d refreshes cannot pay for %0d ACT under RFM_THRESH %0d", rfms, refs, acts, RfmThresh));
  check(rfms > 0, "no RFM");
  check(rfm_bound_judged > judged_before, "scenario not reached: no RFM request judged against its bound");
  check(wrong_rfms == 0, $sformatf("%0d RFM of the other form, RFM_SAME_BANK %0d", wrong_rfms, same_bank));
endtask

task automatic test_rh_rfm_hammer();
  localparam int unsigned BlockThresh = 16;
  int unsigned bank;
  int unsigned acts_before;
  longint refs_before;
  longint rfm_before;
  mirror_row_hammer_reset();
  cfg.set_reference_refresh();
  bring_up();

  // RFMSB in close-page mode, RFMAB with pages left open
  apb.write(RegPage, 64 | (8 << 16) | (1 << 24));
  rfm_hammer_phase(0, 5, 1, 1'b1, 60);
  program_page(0, 8);
  rfm_hammer_phase(1, 2, 3, 1'b0, 60);

  // RFM off: the count stops at BLOCK_THRESH until refreshes take REF_DEC off
  apb.write(RegPage, 64 | (8 << 16) | (1 << 24));
  program_row_hammer(0, BlockThresh, 8, 0, 1'b0);
  bank = bank_of(6, 2);
  acts_before = u_dimm0.total_acts(bank);
  refs_before = refab_seen[0];
  rfm_before = rfm_seen[0];
  hammer_serial(0, 0, 6, 2, 36);
  wait_cycles(100);
  $display("blocking phase: %0d ACT, highest count %0d (BLOCK_THRESH %0d), %0d REFAB, %0d RH_BLOCK violations",
           u_dimm0.total_acts(bank) - acts_before, u_dimm0.max_act_count(bank), BlockThresh,
           refab_seen[0] - refs_before, u_dimm0.violations_of("RH_BLOCK"));
  check(u_dimm0.total_acts(bank) - acts_before >= 36, "scenario not reached: too few ACT");
  check(u_dimm0.max_act_count(bank) == BlockThresh, $sformatf(
        "highest activation count %0d, BLOCK_THRESH %0d", u_dimm0.max_act_count(bank), BlockThresh));
  check(u_dimm0.violations_of("RH_BLOCK") == 0, "ACT to a bank at BLOCK_THRESH");
  check(rfm_seen[0] == rfm_before, "RFM sent with RFM_THRESH 0");
endtask

// A decrement of one under RFM_DEC with none from refresh: the first RD of the row that the ACT
// taking the bank to RFM_THRESH opened raises the request, and every later read of the bank
// needs the ACT after the RFM.
// The specification bounds the RFM but not the read, so each read gets a fixed watchdog of
// 2,000 cycles, far above a row cycle, an RFM and a refresh together. The DIMM model judges the
// timings and the slot monitor the RFM bound.
localparam int unsigned DecOneReads = 48;
localparam int unsigned DecOneReadLimit = 2000;

task automatic dec_one_phase(string what, int unsigned bg, int unsigned ba, bit rfm_same_bank,
                             ref bit hung);
  int unsigned bank;
  int unsigned acts_before;
  int unsigned rfms_before;
  int unsigned judged_before;
  int unsigned acts;
  int unsigned rfms;
  int unsigned done;
  longint slowest;
  cmb_cmd_e rfm_cmd;
  bank = bank_of(bg, ba);
  rfm_cmd = rfm_same_bank ? CMD_RFMSB : CMD_RFMAB;
  program_row_hammer(8, 0, 0, 1, rfm_same_bank);
  acts_before = dimm_total_acts(0, bank);
  rfms_before = dimm_command_count(0, rfm_cmd);
  judged_before = rfm_bound_judged;
  slowest = 0;
  done = 0;

  for (int i = 0; i < int'(DecOneReads); i++) begin
    cmb_axi_burst b;
    longint sent;
    b = line_read(0, cfg.line_of(0, bg, ba, 17'h1C0 + i % 2, i % row_lines()), 8'h5);
    sent = cycle;
    send(0, b);
    while (b.r_seen < b.beats && cycle - sent < DecOneReadLimit) @(posedge clk);
    if (cycle - sent > slowest) slowest = cycle - sent;
    if (b.r_seen < b.beats) begin
      check(1'b0, $sformatf("%s: read %0d of bg%0d ba%0d not returned %0d cycles after its AR was queued, bank count %0d in the DIMM model",
                            what, i, bg, ba, DecOneReadLimit, u_dimm0.act_count(bank)));
      // The read cannot be taken back, so end the run soon rather than at the drain's limit
      hung = 1'b1;
      cycle_budget = cycle + 5000;
      break;
    end
    done++;
  end

  acts = dimm_total_acts(0, bank) - acts_before;
  rfms = dimm_command_count(0, rfm_cmd) - rfms_before;
  $display("%s: %0d of %0d reads returned, slowest %0d cycles, %0d ACT, %0d %s, highest count %0d, %0d RFM requests judged",
           what, done, DecOneReads, slowest, acts, rfms, rfm_same_bank ? "RFMSB" : "RFMAB",
           dimm_max_act_count(0, bank), rfm_bound_judged - judged_before);
  if (hung) return;
  check(acts >= DecOneReads, $sformatf("scenario not reached: %0d ACT for %0d reads", acts, DecOneReads));
  check(rfms >= 10, $sformatf("scenario not reached: only %0d RFM", rfms));
  check(rfm_bound_judged > judged_before, "scenario not reached: no RFM request judged against its bound");
endtask

task automatic test_rh_rfm_dec_one();
  bit hung;
  mirror_row_hammer_reset();
  cfg.set_reference_refresh();
  bring_up();
  hung = 1'b0;
  dec_one_phase("RFMAB, all-bank refresh", 2, 1, 1'b0, hung);
  if (!hung) dec_one_phase("RFMSB, all-bank refresh", 5, 2, 1'b1, hung);
  if (!hung) begin
    program_refresh_mode(1'b1, 650, 2, 2);
    dec_one_phase("RFMSB, same-bank refresh", 3, 3, 1'b1, hung);
  end
  if (!hung) dec_one_phase("RFMAB, same-bank refresh", 6, 0, 1'b0, hung);
endtask

// Same-bank refresh must lower the activation counts like an all-bank one. The watcher judges
// every RFM on subchannel 0 by the DIMM model's own counts, taken before the slot is applied.
int unsigned rfm_below_model = 0;
int unsigned rfm_checked = 0;
bit          rfm_watch_on = 1'b0;

always begin
  @(negedge clk);
  #0.05;
  if (rfm_watch_on && rst_n)
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      bit needed;
      slot = phy_slot[0][k];
      if (slot.valid !== 1'b1 || !(slot.cmd inside {CMD_RFMAB, CMD_RFMSB})) continue;
      needed = 1'b0;
      for (int b = 0; b < NumBanks; b++)
        if (covers(slot.cmd == CMD_RFMAB, 32'(slot.ba), b) && u_dimm0.act_count(b) >= rh_rfm_thresh)
          needed = 1'b1;
      rfm_checked++;
      if (!needed) begin
        rfm_below_model++;
        check(1'b0, $sformatf("RFM ba%0d in cycle %0d with every covered bank below RFM_THRESH %0d in the DIMM model",
                              slot.ba, cycle, rh_rfm_thresh));
      end
    end
end

// Serial reads until the DIMM model's count of the bank reaches the target; each read's time
// from AR to its last beat must stay under the limit while the model's count is below
// BLOCK_THRESH, because only a count at the threshold may hold the ACT back
task automatic hammer_to(int unsigned bg, int unsigned ba, int unsigned target, int unsigned max_reads,
                         int unsigned wait_limit, ref int unsigned reads, ref longint slowest);
  int unsigned bank;
  bank = bank_of(bg, ba);
  for (int i = 0; i < int'(max_reads) && u_dimm0.act_count(bank) < target; i++) begin
    longint sent_at;
    int unsigned count_before;
    count_before = u_dimm0.act_count(bank);
    sent_at = cycle;
    send(0, line_read(0, cfg.line_of(0, bg, ba, 17'h180 + reads % 2, reads % row_lines()), 8'h3));
    drain(20_000);
    reads++;
    if (cycle - sent_at > slowest) slowest = cycle - sent_at;
    if (rh_block_thresh != 0 && count_before < rh_block_thresh && cycle - sent_at > wait_limit)
      check(1'b0, $sformatf("read to bg%0d ba%0d took %0d cycles with the DIMM model's count at %0d, BLOCK_THRESH %0d",
                            bg, ba, cycle - sent_at, count_before, rh_block_thresh));
  end
endtask

// Wait until REFSBs of the bank's index have taken the DIMM model's count to the target
task automatic wait_refsb_cover(int unsigned bank, int unsigned target, ref int unsigned covers_seen);
  longint seen;
  longint started;
  seen = refsb_seen[0];
  started = cycle;
  while (u_dimm0.act_count(bank) > target && cycle - started < 20_000) begin
    @(posedge clk);
    if (refsb_seen[0] != seen) begin
      seen = refsb_seen[0];
      if (refsb_index[0] == int'(bank % 4)) covers_seen++;
    end
  end
  check(u_dimm0.act_count(bank) <= target, $sformatf(
        "scenario not reached: the DIMM model's count of bg%0d ba%0d is %0d after %0d covering REFSB",
        bank / 4, bank % 4, u_dimm0.act_count(bank), covers_seen));
endtask

// Hammer a bank to just below RFM_THRESH under same-bank refresh, let REFSBs lower it, and
// hammer on: RFMs must follow the DIMM model's count. Then, with the RFM off, the same at
// BLOCK_THRESH: no read waits on a block while the model's count is below the threshold.
task automatic test_rh_refsb_decrement();
  localparam int unsigned Interval = 650;
  localparam int unsigned RfmThresh = 12;
  localparam int unsigned BlockThresh = 16;
  localparam int unsigned RefDec = 4;
  localparam int unsigned RfmDec = 8;
  localparam int unsigned WaitLimit = 400;
  int unsigned bank;
  int unsigned reads;
  int unsigned covering;
  int unsigned rfms_before;
  longint slowest;
  mirror_row_hammer_reset();
  cfg.ref_enable = 1'b0;
  bring_up();
  apb.write(RegPage, 64 | (8 << 16) | (1 << 24));
  program_refresh_mode(1'b1, Interval, 2, 0);
  bank = bank_of(5, 1);
  reads = 0;
  covering = 0;
  slowest = 0;

  // RFMSB at RFM_THRESH
  program_row_hammer(RfmThresh, BlockThresh, RefDec, RfmDec, 1'b1);
  rfm_watch_on = 1'b1;
  hammer_to(5, 1, RfmThresh - 1, 200, WaitLimit, reads, slowest);
  check(u_dimm0.act_count(bank) == RfmThresh - 1, $sformatf(
        "scenario not reached: count %0d after %0d reads", u_dimm0.act_count(bank), reads));
  wait_refsb_cover(bank, RfmThresh - 1 - 2 * RefDec, covering);
  rfms_before = u_dimm0.command_count(CMD_RFMSB);
  hammer_to(5, 1, 511, 3 * RfmThresh, WaitLimit, reads, slowest);
  $display("RFM phase: %0d reads, %0d covering REFSB, %0d RFMSB after them, %0d RFM judged, highest count %0d",
           reads, covering, u_dimm0.command_count(CMD_RFMSB) - rfms_before, rfm_checked,
           u_dimm0.max_act_count(bank));
  check(u_dimm0.command_count(CMD_RFMSB) > rfms_before, "scenario not reached: no RFMSB after the REFSBs");

  // Blocking alone
  program_row_hammer(0, BlockThresh, RefDec, 0, 1'b1);
  hammer_to(5, 1, BlockThresh - 1, 200, WaitLimit, reads, slowest);
  check(u_dimm0.act_count(bank) == BlockThresh - 1, $sformatf(
        "scenario not reached: count %0d below BLOCK_THRESH", u_dimm0.act_count(bank)));
  covering = 0;
  wait_refsb_cover(bank, BlockThresh - 1 - 2 * RefDec, covering);
  hammer_to(5, 1, BlockThresh - 1, 2 * RefDec, WaitLimit, reads, slowest);
  drain();
  rfm_watch_on = 1'b0;
  $display("blocking phase: %0d reads in all, %0d covering REFSB, slowest read %0d cycles (limit %0d), %0d RH_BLOCK violations",
           reads, covering, slowest, WaitLimit, u_dimm0.violations_of("RH_BLOCK"));
  check(u_dimm0.violations_of("RH_BLOCK") == 0, "ACT to a bank at BLOCK_THRESH");
  check(rfm_below_model == 0, $sformatf("%0d RFM below the DIMM model's RFM_THRESH", rfm_below_model));
endtask

// The customer's corner case: a refresh falls due in the cycle a page-hit stream takes the
// bank's count to RFM_THRESH. The crossing ACT is placed exactly at each cycle from 30 before
// to 4 after the refresh of an idle controller, whose due cycle lies a few pipeline cycles
// before it, so one trial meets it in the same cycle. An early crossing is followed by the RFM,
// a late one by the refresh alone (REF_DEC clears the count), and the sweep must show both.
task automatic rh_corner_trial(int unsigned bank, int offset, longint due, ref int outcome);
  longint unsigned row_base;
  longint sent_at;
  longint act_at;
  int latency;
  longint rfm_before;
  longint ref_before;
  string result;
  row_base = 17'h200 + 8 * (offset + 32);

  // Three activations with page hits between them, the third one timed to find the latency
  latency = 0;
  for (int r = 0; r < 3; r++) begin
    longint opened;
    opened = act_time[0][bank];
    sent_at = cycle;
    for (int h = 0; h < 3; h++) send(0, line_read(0, cfg.line_of(0, bank / 4, bank % 4, 32'(row_base + r), h), 8'(h)));
    while (act_time[0][bank] == opened) @(posedge clk);
    latency = int'(act_time[0][bank] - sent_at);
    drain();
  end

  // The crossing ACT aimed at due + offset
  rfm_before = rfm_seen[0];
  ref_before = refab_seen[0];
  while (cycle < due + offset - latency) @(posedge clk);
  act_at = act_time[0][bank];
  for (int h = 0; h < 3; h++) send(0, line_read(0, cfg.line_of(0, bank / 4, bank % 4, 32'(row_base + 3), h), 8'(h)));
  while (act_time[0][bank] == act_at) @(posedge clk);
  act_at = act_time[0][bank];
  drain();
  while (refab_seen[0] == ref_before) @(posedge clk);
  wait_cycles(20);
  outcome = (rfm_seen[0] > rfm_before) ? 1 : 0;
  result = outcome ? "RFM sent" : "no RFM";
  $display("corner trial: crossing ACT at due + (%0d) (aimed %0d), refresh at due + (%0d), %s",
           act_at - due, offset, last_refresh_time[0] - due, result);
endtask

task automatic test_ref_rh_corner();
  localparam int unsigned Interval = 500;
  int unsigned bank;
  longint first_ref;
  longint due;
  int outcome[int];
  bit seen_rfm;
  bit seen_ref_only;
  bit adjacent;
  longint stalled;
  longint last_beats;
  longint last_progress;
  int unsigned judged_before;
  mirror_row_hammer_reset();
  cfg.ref_enable = 1'b0;
  bring_up();
  program_page(0, 8);
  bank = bank_of(6, 2);

  // All-bank refresh, nothing pulled in, so a refresh goes out only once it is owed
  program_row_hammer(4, 12, 16, 16, 1'b0);
  program_refresh_mode(1'b0, Interval, 2, 0);
  while (refab_seen[0] == 0) @(posedge clk);
  first_ref = last_refresh_time[0];
  judged_before = rfm_bound_judged;
  for (int offset = -30; offset <= 4; offset++) begin
    int result;
    due = first_ref + Interval * ((cycle - first_ref) / Interval + 1);
    rh_corner_trial(bank, offset, due, result);
    outcome[offset] = result;
  end
  seen_rfm = 1'b0;
  seen_ref_only = 1'b0;
  adjacent = 1'b0;
  foreach (outcome[o]) begin
    if (outcome[o] == 1) seen_rfm = 1'b1;
    else seen_ref_only = 1'b1;
    if (outcome.exists(o + 1) && outcome[o+1] != outcome[o]) adjacent = 1'b1;
  end
  check(seen_rfm && seen_ref_only && adjacent,
        "scenario not reached: the sweep did not pass from RFM-first to refresh-first");
  $display("corner sweep: %0d RFM requests judged, slowest served in %0d cycles",
           rfm_bound_judged - judged_before, rfm_bound_worst);
  check(rfm_bound_judged > judged_before, "scenario not reached: no RFM request judged against its bound");

  // Same-bank mode with the read queue full of requests to a bank of index 0, whose REFSB is
  // owed below its postponement limit when the count reaches RFM_THRESH, which makes it urgent.
  // Reads must keep completing.
  wait_cycles(200);
  program_refresh_mode(1'b1, 650, 3, 0);
  program_row_hammer(24, 0, 16, 16, 1'b1);
  bank = bank_of(1, 0);
  last_beats = sb.n_r_beats;
  last_progress = cycle;
  stalled = 0;
  owed_refresh_met_rfm = 0;
  for (int c = 0; c < 5000; c++) begin
    for (int p = 0; p < int'(NumPorts); p++)
    if (master[p].ar_q.size() < 4)
      send(p, line_read(p, cfg.line_of(0, 1, 0, 17'h300 + test_rng.range(7), test_rng.range(row_lines() - 1)),
                        8'(test_rng.range(7))));
    if (sb.n_r_beats != last_beats) begin
      last_beats = sb.n_r_beats;
      last_progress = cycle;
    end
    if (cycle - last_progress > stalled) stalled = cycle - last_progress;
    @(posedge clk);
  end
  drain();
  $display("queue-full phase: %0d crossings with the covering refresh owed, longest stall %0d cycles, %0d REFSB, %0d RFM",
           owed_refresh_met_rfm, stalled, refsb_seen[0], rfm_seen[0]);
  check(owed_refresh_met_rfm > 0, "scenario not reached: no crossing while the refresh was owed");
  check(stalled < 400, $sformatf("reads stalled for %0d cycles", stalled));
endtask

// RFMSB order across two bank indices, an RFM request held across a list run, and an urgent
// all-bank refresh in RFMSB mode. The watcher keeps the ACT cycles of subchannel 0, for
// following decrement walks, and its PRE and maintenance commands in slot order.
typedef struct {
  longint   cycle;
  cmb_cmd_e cmd;
  int       ba;
} order_event_t;

bit           order_watch_on = 1'b0;
bit           order_act_cycle[longint];
order_event_t order_events[$];
int unsigned  order_reads[NumBanks];

always begin
  @(negedge clk);
  #0.05;
  if (order_watch_on && rst_n)
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      order_event_t event_seen;
      slot = phy_slot[0][k];
      if (slot.valid !== 1'b1) continue;
      if (slot.cmd == CMD_ACT) order_act_cycle[cycle] = 1'b1;
      if (!(slot.cmd inside {CMD_PRE, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB})) continue;
      event_seen.cycle = cycle;
      event_seen.cmd = cmb_cmd_e'(slot.cmd);
      event_seen.ba = int'(slot.ba);
      order_events.push_back(event_seen);
    end
end

// T_RFM of the RFM service bound for the given number of banks to close
function longint order_t_rfm(int unsigned banks);
  int unsigned close;
  close = cfg.tim[2];
  if (cfg.tim[11] > close) close = cfg.tim[11];
  if (cfg.tim[16] + 8 + cfg.tim[12] > close) close = cfg.tim[16] + 8 + cfg.tim[12];
  return longint'((close + 7) / 8 + (cfg.tim[1] + 7) / 8 + banks + 8);
endfunction

// First cycle that starts with no step owed, when cycle m starts with the given steps owed
function longint order_walk_end(longint m, int unsigned steps);
  longint c;
  int unsigned made;
  c = m;
  made = 0;
  while (made < steps) begin
    if (!order_act_cycle.exists(c)) made++;
    c++;
  end
  return c;
endfunction

// Index of the first maintenance command on subchannel 0 after the given cycle, or -1
function int order_next_maint(longint after);
  foreach (order_events[i])
    if (order_events[i].cycle > after && order_events[i].cmd != CMD_PRE) return i;
  return -1;
endfunction

function int unsigned order_pres_between(longint from, longint upto);
  int unsigned n;
  n = 0;
  foreach (order_events[i])
    if (order_events[i].cmd == CMD_PRE && order_events[i].cycle > from && order_events[i].cycle < upto) n++;
  return n;
endfunction

// The monitor's record of the bank's stretch that a REF or RFM ended in the given cycle
function bit order_stretch(int unsigned bank, longint served, output rfm_stretch_t found);
  foreach (rfm_ended[i])
    if (rfm_ended[i].sc == 0 && rfm_ended[i].bank == int'(bank) && rfm_ended[i].served == served) begin
      found = rfm_ended[i];
      return 1'b1;
    end
  return 1'b0;
endfunction

function longint unsigned order_line(int unsigned bank, int unsigned n);
  return cfg.line_of(0, bank / 4, bank % 4, 17'h1C0 + n % 2, n % 8);
endfunction

// One read to the row that is not open, so it needs an ACT of its own
function void order_read(int unsigned bank);
  send(0, line_read(0, order_line(bank, order_reads[bank]), 8'(bank)));
  order_reads[bank]++;
endfunction

// The cycle of the bank's next ACT on subchannel 0, or -1 if none comes
task automatic order_wait_act(int unsigned bank, longint previous, output longint seen);
  int unsigned waited;
  waited = 0;
  while (act_time[0][bank] == previous && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  seen = (act_time[0][bank] == previous) ? -1 : act_time[0][bank];
endtask

// R of a bank on subchannel 0 whose ACT in the given cycle took it to RFM_THRESH: the cycle after
// the first RD, WR or close of the row that ACT opened, or -1 if none came
function longint order_request(int unsigned bank, longint act);
  if (act < 0 || act_time[0][bank] != act || use_time[0][bank] < 0) return -1;
  return use_time[0][bank] + 1;
endfunction

// Serial reads until the DIMM model's count of the bank is the target. A count above it waits
// for the RFM it has requested.
task automatic order_hammer_to(int unsigned bank, int unsigned target);
  int unsigned waited;
  waited = 0;
  while (u_dimm0.act_count(bank) > target && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  for (int i = 0; i < 40 && u_dimm0.act_count(bank) < target; i++) begin
    order_read(bank);
    drain(20_000);
  end
  check(u_dimm0.act_count(bank) == target, $sformatf("bank %0d count %0d, wanted %0d", bank,
                                                      u_dimm0.act_count(bank), target));
endtask

// Bank 31 (index 3) reaches RFM_THRESH, and bank 5 (index 1) follows while RFMSB 3 is still
// pending. RFMSB 3 must go first within the bound from R3, and RFMSB 1 must follow within the
// bound of the stretch that bank 5 starts once the decrement of RFMSB 3 is done.
task automatic order_index_trial(int unsigned thresh, ref int unsigned reached);
  longint act_high;
  longint act_low;
  longint prev_high;
  longint prev_low;
  longint r_high;
  longint r_low;
  longint m_high;
  longint m_low;
  longint deadline;
  int first;
  int second;
  rfm_stretch_t record;
  order_hammer_to(5, thresh - 1);
  order_hammer_to(31, thresh - 1);
  wait_cycles(60);

  // The crossing ACTs. Each bank requests its RFM only after the RD of its new row, so bank 5's
  // read follows a few cycles behind bank 31's rather than after its ACT.
  prev_high = act_time[0][31];
  prev_low = act_time[0][5];
  order_read(31);
  wait_cycles(3);
  order_read(5);
  order_wait_act(31, prev_high, act_high);
  order_wait_act(5, prev_low, act_low);
  drain();
  wait_cycles(300);
  check(act_high >= 0 && act_low >= 0, "no ACT for a read to a bank below RFM_THRESH");
  if (act_high < 0 || act_low < 0) return;

  r_high = order_request(31, act_high);
  r_low = order_request(5, act_low);
  first = order_next_maint(act_high);
  check(first >= 0, "no REF or RFM after bank 31 reached RFM_THRESH");
  if (first < 0) return;
  m_high = order_events[first].cycle;
  if (!(r_high >= 0 && r_low > r_high && r_low < m_high)) begin
    $display("order trial: ACT of bank 31 in cycle %0d, of bank 5 in cycle %0d, R3 %0d, R1 %0d, first REF or RFM in cycle %0d, not the case",
             act_high, act_low, r_high, r_low, m_high);
    return;
  end
  reached++;
  deadline = r_high + order_t_rfm(8);
  check(order_events[first].cmd == CMD_RFMSB && order_events[first].ba == 3, $sformatf(
        "first REF or RFM after R3 = %0d and R1 = %0d is %s %0d in cycle %0d, expected RFMSB 3",
        r_high, r_low, order_events[first].cmd.name(), order_events[first].ba, m_high));
  check(m_high <= deadline, $sformatf("first RFMSB in cycle %0d, R3 %0d, bound %0d", m_high, r_high, deadline));
  check(order_stretch(5, m_high, record) && record.first == r_low && !record.exempt,
        "the slot monitor has no judged stretch of bank 5 from R1 passed by RFMSB 3");

  // Bank 5 starts again once the 8 steps of the first RFMSB are done
  r_low = order_walk_end(m_high, 8);
  second = order_next_maint(m_high);
  check(second >= 0, "no REF or RFM after the first RFMSB");
  if (second < 0) return;
  m_low = order_events[second].cycle;
  deadline = r_low + order_t_rfm(8);
  if (m_high + (cfg.tim[19] + 7) / 8 + 4 > deadline) deadline = m_high + (cfg.tim[19] + 7) / 8 + 4;
  check(order_events[second].cmd == CMD_RFMSB && order_events[second].ba == 1, $sformatf(
        "REF or RFM after the first RFMSB is %s %0d in cycle %0d, expected RFMSB 1",
        order_events[second].cmd.name(), order_events[second].ba, m_low));
  check(m_low <= deadline, $sformatf("second RFMSB in cycle %0d, bank 5 again from %0d, bound %0d",
                                     m_low, r_low, deadline));
  $display("order trial: R3 %0d, R1 %0d, %s %0d in cycle %0d (bound %0d), bank 5 again from %0d, %s %0d in cycle %0d (bound %0d)",
           r_high, order_request(5, act_low), order_events[first].cmd.name(), order_events[first].ba, m_high,
           r_high + order_t_rfm(8), r_low, order_events[second].cmd.name(), order_events[second].ba,
           m_low, deadline);

  // The slot monitor found the same stretches and judged them
  check(order_stretch(31, m_high, record) && record.first == r_high && !record.exempt,
        "the slot monitor has no judged stretch of bank 31 from R3 ended by RFMSB 3");
  check(order_stretch(5, m_low, record) && record.first == r_low && !record.exempt,
        "the slot monitor has no judged stretch of bank 5 after the decrement of RFMSB 3");
endtask

// Bank 31 reaches RFM_THRESH and a command list that only waits starts before its RFMSB is
// placed. The stretch the list run overlaps is not judged, and the bank starts a new one where
// the run ends, which the monitor judges in full.
task automatic order_list_trial(int unsigned thresh, ref int unsigned reached);
  cmb_list_op_t list[$];
  longint act_high;
  longint list_end;
  longint deadline;
  int unsigned restarted;
  int first;
  rfm_stretch_t record;
  list.push_back(cmb_apb_driver::op(0, 0, 60));
  list.push_back(cmb_apb_driver::op(ListOpEnd, 0, 0));
  apb.load_list(list);
  order_hammer_to(31, thresh - 1);
  wait_cycles(60);
  restarted = rfm_bound_restarted;
  order_read(31);
  order_wait_act(31, act_time[0][31], act_high);
  apb.start_list(1'b0);
  apb.wait_list_done();
  list_end = cycle;
  drain();
  wait_cycles(200);
  check(act_high >= 0, "no ACT for a read to bank 31 below RFM_THRESH");
  if (act_high < 0) return;
  first = order_next_maint(act_high);
  check(first >= 0, "no REF or RFM after bank 31 reached RFM_THRESH");
  if (first < 0) return;
  if (rfm_bound_restarted == restarted
      || !order_stretch(31, order_events[first].cycle, record)
      || record.first <= order_request(31, act_high)) begin
    $display("list trial: ACT of bank 31 in cycle %0d, %s %0d in cycle %0d, list done by %0d, not the case",
             act_high, order_events[first].cmd.name(), order_events[first].ba,
             order_events[first].cycle, list_end);
    return;
  end
  reached++;
  deadline = record.first + order_t_rfm(8);
  check(order_events[first].cmd == CMD_RFMSB && order_events[first].ba == 3, $sformatf(
        "first REF or RFM after the list run is %s %0d, expected RFMSB 3",
        order_events[first].cmd.name(), order_events[first].ba));
  check(!record.exempt && order_events[first].cycle <= deadline, $sformatf(
        "RFMSB 3 in cycle %0d, the stretch after the list run from %0d, bound %0d, judged %0d",
        order_events[first].cycle, record.first, deadline, !record.exempt));
  $display("list trial: ACT of bank 31 in cycle %0d, list done by %0d, new stretch from %0d, %s %0d in cycle %0d (bound %0d)",
           act_high, list_end, record.first, order_events[first].cmd.name(), order_events[first].ba,
           order_events[first].cycle, deadline);
endtask

// Row-hit reads that keep banks 0 to 30 of subchannel 0 open and every queue busy
bit order_stream_stop = 1'b0;

task automatic order_stream();
  while (!order_stream_stop) begin
    for (int p = 0; p < int'(NumPorts); p++)
      if (master[p].ar_q.size() < 4) begin
        int unsigned bank;
        bank = test_rng.range(30);
        send(p, line_read(p, cfg.line_of(0, bank / 4, bank % 4, 17'h240, test_rng.range(7)), 8'(p)));
      end
    @(posedge clk);
  end
endtask

// One refresh owed below its limit, every bank open, then the ACT that takes bank 31 to
// RFM_THRESH makes the REFAB urgent at once. The REFAB goes first, closes every bank and must
// be on the slots by R + T_RFM with N = 32. The urgency comes before R, the cycle after the
// first RD or close of bank 31's new row, so R does not move.
task automatic order_urgent_trial(int unsigned thresh, ref int unsigned reached);
  longint act_high;
  longint r_high;
  longint refab_before;
  longint rfm_before;
  longint deadline;
  int first;
  int unsigned closed;
  int debt;
  rfm_stretch_t record;
  bit refab_early;

  // Bank 31 to one below RFM_THRESH right after a refresh, then every bank opened and kept busy
  // until the next interval leaves one refresh owed
  refab_before = refab_seen[0];
  while (refab_seen[0] == refab_before) @(posedge clk);
  order_hammer_to(31, thresh - 1);
  order_stream_stop = 1'b0;
  fork
    order_stream();
  join_none
  while (dimm_debt(0) < 1) @(posedge clk);
  wait_cycles(40);
  debt = dimm_debt(0);

  // The crossing ACT
  refab_before = refab_seen[0];
  order_read(31);
  order_wait_act(31, act_time[0][31], act_high);
  refab_early = refab_seen[0] != refab_before;

  // R of bank 31, taken before the stream opens the bank again
  for (int waited = 0; waited < 100 && act_high >= 0 && act_time[0][31] == act_high
       && use_time[0][31] < 0; waited++)
    @(posedge clk);
  r_high = order_request(31, act_high);
  rfm_before = rfm_seen[0];
  wait_cycles(200);
  order_stream_stop = 1'b1;
  drain();
  wait_cycles(300);

  first = (act_high < 0) ? -1 : order_next_maint(act_high);
  if (debt != 1 || act_high < 0 || r_high < 0 || refab_early || first < 0) begin
    $display("urgent trial: debt %0d, ACT of bank 31 in cycle %0d, REFAB before it %0d, not the case",
             debt, act_high, refab_early);
    return;
  end
  closed = order_pres_between(act_high, order_events[first].cycle);
  if (closed < 24) begin
    $display("urgent trial: only %0d banks closed for the refresh, not the case", closed);
    return;
  end
  reached++;
  deadline = r_high + order_t_rfm(32);
  check(order_events[first].cmd == CMD_REFAB, $sformatf(
        "first REF or RFM after the urgency is %s in cycle %0d, expected the urgent REFAB",
        order_events[first].cmd.name(), order_events[first].cycle));
  check(order_events[first].cycle <= deadline, $sformatf(
        "REFAB in cycle %0d after closing %0d banks, R %0d, bound %0d",
        order_events[first].cycle, closed, r_high, deadline));
  check(rfm_seen[0] == rfm_before, $sformatf(
        "%0d RFM after the REFAB took bank 31 below RFM_THRESH", rfm_seen[0] - rfm_before));
  check(order_stretch(31, order_events[first].cycle, record)
        && record.first == r_high && record.start == record.first && !record.exempt,
        "the slot monitor has no judged stretch of bank 31 from the first use of its row");
  $display("urgent trial: ACT of bank 31 in cycle %0d, %0d banks closed, REFAB in cycle %0d (bound %0d)",
           act_high, closed, order_events[first].cycle, deadline);
endtask

task automatic test_rh_rfm_order();
  localparam int unsigned RfmThresh = 12;
  localparam int unsigned BlockThresh = 16;
  localparam int unsigned RefDec = 2;
  localparam int unsigned RfmDec = 8;
  int unsigned reached;
  mirror_row_hammer_reset();
  cfg.ref_enable = 1'b0;
  bring_up();
  program_page(0, 8);
  for (int b = 0; b < NumBanks; b++) order_reads[b] = 0;

  // Known data in the lines the hammer reads, one row at a time to keep the counts low
  for (int row = 0; row < 2; row++) begin
    for (int n = row; n < 16; n += 2) begin
      send(n % NumPorts, line_write(n % NumPorts, order_line(31, n), 8'(n)));
      send(n % NumPorts, line_write(n % NumPorts, order_line(5, n), 8'(n)));
    end
    drain();
  end
  program_row_hammer(RfmThresh, BlockThresh, RefDec, RfmDec, 1'b1);
  rfm_ended_on = 1'b1;
  order_watch_on = 1'b1;

  // A lower index reaches RFM_THRESH while the RFMSB of a higher one is pending
  reached = 0;
  for (int trial = 0; trial < 6 && reached < 3; trial++) order_index_trial(RfmThresh, reached);
  $display("index phase: %0d of the trials reached the case", reached);
  check(reached >= 2, "scenario not reached: bank 5 never reached RFM_THRESH while RFMSB 3 was pending");

  // An RFM request held across a list run
  reached = 0;
  for (int trial = 0; trial < 3 && reached < 1; trial++) order_list_trial(RfmThresh, reached);
  $display("list phase: %0d of the trials reached the case", reached);
  check(reached >= 1, "scenario not reached: no RFM stretch begun at the end of a list run");

  // An owed REFAB made urgent by the RFM request, with every bank open
  program_refresh_mode(1'b0, 1300, 2, 0);
  reached = 0;
  for (int trial = 0; trial < 4 && reached < 2; trial++) order_urgent_trial(RfmThresh, reached);
  $display("urgent phase: %0d of the trials reached the case", reached);
  check(reached >= 1, "scenario not reached: no urgent REFAB with every bank open");

  check(u_dimm0.violations_of("RH_BLOCK") == 0, "ACT to a bank at BLOCK_THRESH");
  check(u_dimm0.max_act_count(31) <= RfmThresh && u_dimm0.max_act_count(5) <= RfmThresh, $sformatf(
        "highest counts %0d and %0d, RFM_THRESH %0d", u_dimm0.max_act_count(31),
        u_dimm0.max_act_count(5), RfmThresh));
  order_watch_on = 1'b0;
  rfm_ended_on = 1'b0;
endtask

// A kept RFMSB name across an urgent REFsb of another index and across a power-down. The
// watcher keeps the PDE and PDX cycles of both subchannels.
typedef struct {
  int       sc;
  longint   cycle;
  cmb_cmd_e cmd;
} kept_power_t;

bit          kept_watch_on = 1'b0;
kept_power_t kept_power[$];

always begin
  @(negedge clk);
  #0.05;
  if (kept_watch_on && rst_n)
    for (int s = 0; s < NumSc; s++)
    for (int k = 0; k < SlotsPerCycle; k++) begin
      cmb_slot_t slot;
      kept_power_t seen;
      slot = phy_slot[s][k];
      if (slot.valid !== 1'b1 || !(slot.cmd inside {CMD_PDE, CMD_PDX})) continue;
      seen.sc = s;
      seen.cycle = cycle;
      seen.cmd = cmb_cmd_e'(slot.cmd);
      kept_power.push_back(seen);
    end
end

// The monitor's name of the given index on subchannel 0 that was given in the given cycle
function bit kept_name(int index, longint since, output rfm_name_t found);
  foreach (rfm_names[i])
    if (rfm_names[i].sc == 0 && rfm_names[i].index == index && rfm_names[i].since == since) begin
      found = rfm_names[i];
      return 1'b1;
    end
  return 1'b0;
endfunction

// One write to the row of the bank that is not open, so it needs an ACT of its own
function void kept_write(int unsigned bank);
  send(0, line_write(0, order_line(bank, order_reads[bank]), 8'(bank)));
  order_reads[bank]++;
endfunction

// Known data in the lines the trials read and write
task automatic kept_fill(int unsigned banks[$]);
  for (int row = 0; row < 2; row++) begin
    for (int n = row; n < 16; n += 2)
      foreach (banks[i]) send(n % NumPorts, line_write(n % NumPorts, order_line(banks[i], n), 8'(n)));
    drain();
  end
endtask

// Page hits from port 1 to bank 0 (index 0) and bank 5 (index 1) of subchannel 0. They keep
// the owed REFsb 0 below its limit waiting, and REFsb 1 after it, so the RFMSBs are the only
// maintenance left once REFsb 0 is out. The two banks sit in different bank groups and get
// three lines in four cycles, which the scheduler serves without filling the read queue. Bank 0
// drops out once the crossings begin, since its hits then wait for the urgent REFsb 0.
bit kept_stream_stop = 1'b0;
bit kept_stream_zero = 1'b1;

function longint unsigned kept_stream_line(int unsigned bank, int unsigned col);
  return cfg.line_of(0, bank / 4, bank % 4, 17'h240, col);
endfunction

task automatic kept_stream();
  int unsigned turn;
  turn = 0;
  while (!kept_stream_stop) begin
    if (turn % 4 != 3 && master[1].ar_q.size() < 2)
      send(1, line_read(1, kept_stream_line((kept_stream_zero && turn % 2 == 0) ? 0 : 5, turn % 4), 8'h1));
    turn++;
    @(posedge clk);
  end
endtask

// Index of the first RFM on subchannel 0 after the given cycle, or -1
function int order_next_rfm(longint after);
  foreach (order_events[i])
    if (order_events[i].cycle > after && order_events[i].cmd inside {CMD_RFMAB, CMD_RFMSB}) return i;
  return -1;
endfunction

// Same-bank refresh with one REFsb 0 owed below its limit and held back by the stream. Bank 8
// (index 0) reaches RFM_THRESH and makes REFsb 0 urgent, bank 31 (index 3) follows and is
// named, and bank 14 (index 2) follows while index 3 is named. The urgent REFsb 0 goes first
// and ends every stretch, and both banks start again in cycle X once its decrement is done.
// Index 3 stays named, so RFMSB 3 must come next, within the bound from X, and RFMSB 2 after
// it within the bound of bank 14's next stretch.
task automatic kept_refsb_trial(int unsigned thresh, int unsigned interval, ref int unsigned reached);
  longint act_zero;
  longint act_high;
  longint act_low;
  longint prev_zero;
  longint prev_high;
  longint prev_low;
  longint refsb_before;
  longint x;
  longint r_low;
  longint deadline;
  int first;
  int second;
  int third;
  rfm_stretch_t record;
  rfm_name_t name;

  // A whole round done, nothing owed, and the interval far from its end
  while (refsb_next[0] != 0 || dimm_debt(0) != 0 || u_dimm0.cycles_to_interval_end() < interval * 2 / 3)
    @(posedge clk);
  order_hammer_to(8, thresh - 1);
  order_hammer_to(31, thresh - 1);
  order_hammer_to(14, thresh - 1);

  // The stream holds REFsb 0 back once it is owed
  refsb_before = refsb_seen[0];
  kept_stream_stop = 1'b0;
  kept_stream_zero = 1'b1;
  fork
    kept_stream();
  join_none
  while (dimm_debt(0) < 1 && u_dimm0.cycles_to_interval_end() >= 0) @(posedge clk);
  wait_cycles(40);
  if (refsb_seen[0] != refsb_before || refsb_next[0] != 0 || dimm_debt(0) != 1) begin
    $display("refsb trial: a REFSB went before the crossings, or debt %0d, not the case", dimm_debt(0));
    kept_stream_stop = 1'b1;
    drain();
    return;
  end

  // The crossing ACTs: bank 8 and bank 31 together, bank 14 a few cycles later. Each bank
  // requests its RFM only after the RD of its new row, so bank 14 does not wait for bank 31's ACT.
  prev_zero = act_time[0][8];
  prev_high = act_time[0][31];
  prev_low = act_time[0][14];
  kept_stream_zero = 1'b0;
  order_read(8);
  order_read(31);
  wait_cycles(3);
  order_read(14);
  order_wait_act(31, prev_high, act_high);
  order_wait_act(14, prev_low, act_low);
  act_zero = (act_time[0][8] == prev_zero) ? -1 : act_time[0][8];
  wait_cycles(250);
  kept_stream_stop = 1'b1;
  drain();
  wait_cycles(400);
  check(act_high >= 0 && act_low >= 0 && act_zero >= 0, "no ACT for a read to a bank below RFM_THRESH");
  if (act_high < 0 || act_low < 0 || act_zero < 0) return;

  first = order_next_maint(act_high);
  second = (first < 0) ? -1 : order_next_rfm(order_events[first].cycle);
  third = (second < 0) ? -1 : order_next_rfm(order_events[second].cycle);
  if (first < 0 || second < 0 || third < 0 || order_events[first].cmd != CMD_REFSB
      || order_events[first].ba != 0 || !(act_low > act_high && order_request(14, act_low) >= 0
                                          && order_request(14, act_low) < order_events[first].cycle)
      || !kept_name(3, order_request(31, act_high), name)) begin
    $display("refsb trial: ACT of bank 8 in cycle %0d, of bank 31 in %0d, of bank 14 in %0d, first REF or RFM %s %0d in cycle %0d, not the case",
             act_zero, act_high, act_low, first < 0 ? "none" : order_events[first].cmd.name(),
             first < 0 ? -1 : order_events[first].ba, first < 0 ? -1 : order_events[first].cycle);
    return;
  end
  reached++;

  // The kept name goes first, RFMSB 3 within the bound of the stretch from X, then RFMSB 2
  x = order_walk_end(order_events[first].cycle, 8);
  check(order_events[second].cmd == CMD_RFMSB && order_events[second].ba == 3, $sformatf(
        "first RFM after the urgent REFSB 0 is %s %0d in cycle %0d, expected RFMSB 3 of the kept name",
        order_events[second].cmd.name(), order_events[second].ba, order_events[second].cycle));
  check(order_events[third].cmd == CMD_RFMSB && order_events[third].ba == 2, $sformatf(
        "RFM after RFMSB 3 is %s %0d in cycle %0d, expected RFMSB 2",
        order_events[third].cmd.name(), order_events[third].ba, order_events[third].cycle));
  if (order_next_maint(order_events[first].cycle) == second) begin
    deadline = x + order_t_rfm(8);
    if (order_events[first].cycle + (cfg.tim[19] + 7) / 8 + 4 > deadline)
      deadline = order_events[first].cycle + (cfg.tim[19] + 7) / 8 + 4;
    check(order_events[second].cycle <= deadline, $sformatf(
          "RFMSB 3 in cycle %0d, both banks again from %0d, bound %0d", order_events[second].cycle, x, deadline));
  end
  r_low = order_walk_end(order_events[second].cycle, 8);
  deadline = r_low + order_t_rfm(8);
  if (order_events[second].cycle + (cfg.tim[19] + 7) / 8 + 4 > deadline)
    deadline = order_events[second].cycle + (cfg.tim[19] + 7) / 8 + 4;
  if (order_next_maint(order_events[second].cycle) == third)
    check(order_events[third].cycle <= deadline, $sformatf(
          "RFMSB 2 in cycle %0d, bank 14 again from %0d, bound %0d", order_events[third].cycle, r_low, deadline));
  $display("refsb trial: ACT of bank 8 in cycle %0d, index 3 named in %0d, bank 14 at RFM_THRESH from %0d, urgent REFSB 0 in %0d, both again from %0d, RFMSB 3 in %0d, RFMSB 2 in %0d (bound %0d), name ended in %0d",
           act_zero, name.since, order_request(14, act_low), order_events[first].cycle, x, order_events[second].cycle,
           order_events[third].cycle, deadline, name.ended);

  // The monitor kept the name across the REFsb and judged bank 14's stretch from X
  check(name.ended == order_events[second].cycle, $sformatf(
        "the slot monitor ended the name of index 3 in cycle %0d, not at RFMSB 3 in cycle %0d",
        name.ended, order_events[second].cycle));
  check(order_stretch(14, order_events[first].cycle, record) && record.first == order_request(14, act_low),
        "the slot monitor has no stretch of bank 14 from its threshold ended by the urgent REFSB 0");
  if (order_next_maint(order_events[first].cycle) == second) begin
    check(order_stretch(14, order_events[second].cycle, record) && record.first == x && !record.exempt,
          "the slot monitor has no judged stretch of bank 14 from X passed by RFMSB 3");
    check(order_stretch(31, order_events[second].cycle, record) && record.first == x && !record.exempt,
          "the slot monitor has no judged stretch of bank 31 from X ended by RFMSB 3");
  end
endtask

task automatic test_rh_rfm_kept_refsb();
  localparam int unsigned RfmThresh = 12;
  localparam int unsigned Interval = 3000;
  int unsigned reached;
  int unsigned banks[$];
  mirror_row_hammer_reset();
  cfg.ref_enable = 1'b0;
  bring_up();
  program_page(0, 8);
  for (int b = 0; b < NumBanks; b++) order_reads[b] = 0;
  banks = '{8, 31, 14};
  kept_fill(banks);
  for (int n = 0; n < 8; n++)
    send(n % NumPorts, line_write(n % NumPorts, kept_stream_line((n < 4) ? 0 : 5, n % 4), 8'(n)));
  drain();
  program_row_hammer(RfmThresh, 16, 2, 8, 1'b1);
  program_refresh_mode(1'b1, Interval, 4, 0);
  rfm_ended_on = 1'b1;
  order_watch_on = 1'b1;

  reached = 0;
  for (int trial = 0; trial < 6 && reached < 2; trial++) kept_refsb_trial(RfmThresh, Interval, reached);
  $display("refsb phase: %0d of the trials reached the case", reached);
  check(reached >= 1, "scenario not reached: no urgent REFSB of another index inside a kept RFMSB name");
  check(u_dimm0.violations_of("RH_BLOCK") == 0, "ACT to a bank at BLOCK_THRESH");
  order_watch_on = 1'b0;
  rfm_ended_on = 1'b0;
endtask

// Refresh off and a short PD_IDLE. Writes take bank 31 (index 3) and then bank 5 (index 1) to
// RFM_THRESH, so index 3 is named first. The block is idle once the WRs are out, and the PDE
// decision comes before bank 31 can be closed after its WR. Each bank requests its RFM only
// after the WR of its new row, so the crossing writes always go out. tRCD is lowered to 16 tCK
// to keep the WRs close to their ACTs, and odd trials start one cycle later. After PDX both
// banks start new stretches in cycle X, when POWER returns to 0. Index 3 stays named, so RFMSB
// 3 must come first, within the bound from X, and RFMSB 1 after it.
task automatic kept_pd_trial(int unsigned thresh, int unsigned delay, ref int unsigned reached);
  longint act_high;
  longint act_low;
  longint prev_high;
  longint prev_low;
  longint idle_from;
  longint asleep_from;
  bit missing;
  longint pde;
  longint pdx;
  longint x;
  longint r_low;
  longint deadline;
  int first;
  int second;
  int unsigned power_from;
  rfm_stretch_t record;
  rfm_name_t name;
  order_hammer_to(31, thresh - 1);
  order_hammer_to(5, thresh - 1);
  power_timers(2, 0);
  wait_cycles(60 + delay % 2);

  // The crossing writes, then the wake-up read on the other subchannel. PD_IDLE goes back to 0
  // with it, because a second power-down would hold RFMSB 1 until the next wake.
  power_from = kept_power.size();
  prev_high = act_time[0][31];
  prev_low = act_time[0][5];
  kept_write(31);
  wait_cycles(delay);
  kept_write(5);
  order_wait_act(31, prev_high, act_high);

  // STATUS.IDLE and POWER as the block settles, for the report below
  idle_from = -1;
  asleep_from = -1;
  for (int poll = 0; poll < 30; poll++) begin
    int unsigned status;
    apb.read(RegStatus, status);
    if (status[4] && idle_from < 0) idle_from = cycle;
    if (status[17:16] != 0 && asleep_from < 0) asleep_from = cycle;
  end
  act_low = (act_time[0][5] == prev_low) ? -1 : act_time[0][5];
  wait_cycles(60);
  send(1, line_read(1, cfg.line_of(1, 2, 0, 17'h1C0, 0), 8'h40));
  power_timers(0, 0);
  drain();
  wait_cycles(300);
  check(act_high >= 0 && act_low >= 0, "no ACT for a write to a bank below RFM_THRESH");
  if (act_high < 0 || act_low < 0) return;

  // The PDE of subchannel 0 after both ACTs, and the later of the two subchannels' next PDX
  pde = -1;
  pdx = -1;
  for (int i = int'(power_from); i < kept_power.size(); i++)
    if (kept_power[i].sc == 0 && kept_power[i].cmd == CMD_PDE && kept_power[i].cycle > act_low && pde < 0)
      pde = kept_power[i].cycle;
  missing = 1'b0;
  for (int s = 0; s < NumSc; s++) begin
    longint exit_cycle;
    exit_cycle = -1;
    for (int i = int'(power_from); i < kept_power.size(); i++)
      if (pde >= 0 && kept_power[i].sc == s && kept_power[i].cmd == CMD_PDX && kept_power[i].cycle > pde
          && exit_cycle < 0)
        exit_cycle = kept_power[i].cycle;
    if (exit_cycle < 0) missing = 1'b1;
    else if (exit_cycle > pdx) pdx = exit_cycle;
  end
  if (missing) pdx = -1;
  first = order_next_maint(act_high);
  second = (first < 0) ? -1 : order_next_maint(order_events[first].cycle);
  if (pde < 0 || pdx < 0 || first < 0 || second < 0 || !(act_low > act_high)
      || order_events[first].cycle < pdx || !kept_name(3, order_request(31, act_high), name)) begin
    $display("pd trial: ACT of bank 31 in cycle %0d, of bank 5 in %0d, STATUS.IDLE read set in %0d, POWER read nonzero in %0d, PDE in %0d, PDX in %0d, first REF or RFM %s %0d in %0d, then %s %0d in %0d, not the case",
             act_high, act_low, idle_from, asleep_from, pde, pdx,
             first < 0 ? "none" : order_events[first].cmd.name(), first < 0 ? -1 : order_events[first].ba,
             first < 0 ? -1 : order_events[first].cycle, second < 0 ? "none" : order_events[second].cmd.name(),
             second < 0 ? -1 : order_events[second].ba, second < 0 ? -1 : order_events[second].cycle);
    foreach (rfm_names[i])
      if (rfm_names[i].sc == 0 && rfm_names[i].since > act_high - 200)
        $display("pd trial: the slot monitor named index %0d from cycle %0d to %0d", rfm_names[i].index,
                 rfm_names[i].since, rfm_names[i].ended);
    return;
  end
  reached++;

  // X is when POWER returns to 0 after the later PDX
  x = pdx + 1 + ((cfg.tim[18] + 7) / 8 > 1 ? (cfg.tim[18] + 7) / 8 : 1);
  deadline = x + order_t_rfm(8);
  check(order_events[first].cmd == CMD_RFMSB && order_events[first].ba == 3, $sformatf(
        "first REF or RFM after the power-down is %s %0d in cycle %0d, expected RFMSB 3 of the kept name",
        order_events[first].cmd.name(), order_events[first].ba, order_events[first].cycle));
  check(order_events[first].cycle <= deadline, $sformatf(
        "RFMSB 3 in cycle %0d, both banks again from %0d, bound %0d", order_events[first].cycle, x, deadline));
  r_low = order_walk_end(order_events[first].cycle, 8);
  deadline = r_low + order_t_rfm(8);
  if (order_events[first].cycle + (cfg.tim[19] + 7) / 8 + 4 > deadline)
    deadline = order_events[first].cycle + (cfg.tim[19] + 7) / 8 + 4;
  check(order_events[second].cmd == CMD_RFMSB && order_events[second].ba == 1, $sformatf(
        "REF or RFM after RFMSB 3 is %s %0d in cycle %0d, expected RFMSB 1",
        order_events[second].cmd.name(), order_events[second].ba, order_events[second].cycle));
  check(order_events[second].cycle <= deadline, $sformatf(
        "RFMSB 1 in cycle %0d, bank 5 again from %0d, bound %0d", order_events[second].cycle, r_low, deadline));
  $display("pd trial: index 3 named in %0d, bank 5 at RFM_THRESH from %0d, STATUS.IDLE read set in %0d, PDE in %0d, PDX in %0d, both again from %0d, RFMSB 3 in %0d, RFMSB 1 in %0d (bound %0d), name ended in %0d",
           name.since, order_request(5, act_low), idle_from, pde, pdx, x, order_events[first].cycle,
           order_events[second].cycle, deadline, name.ended);

  // The monitor kept the name across the power-down and judged bank 5's stretch from X
  check(name.ended == order_events[first].cycle, $sformatf(
        "the slot monitor ended the name of index 3 in cycle %0d, not at RFMSB 3 in cycle %0d",
        name.ended, order_events[first].cycle));
  check(order_stretch(5, order_events[first].cycle, record) && record.first == x && !record.exempt,
        "the slot monitor has no judged stretch of bank 5 from X passed by RFMSB 3");
  check(order_stretch(31, order_events[first].cycle, record) && record.first == x && !record.exempt,
        "the slot monitor has no judged stretch of bank 31 from X ended by RFMSB 3");
endtask

task automatic test_rh_rfm_kept_pd();
  localparam int unsigned RfmThresh = 12;
  int unsigned reached;
  int unsigned banks[$];
  mirror_row_hammer_reset();
  cfg.ref_enable = 1'b0;
  cfg.tim[0] = 16;
  dimm_param("tRCD", cfg.tim[0]);
  bring_up();
  program_page(0, 8);
  for (int b = 0; b < NumBanks; b++) order_reads[b] = 0;
  banks = '{31, 5};
  kept_fill(banks);
  send(1, line_write(1, cfg.line_of(1, 2, 0, 17'h1C0, 0), 8'h40));
  drain();
  program_row_hammer(RfmThresh, 16, 2, 8, 1'b1);
  rfm_ended_on = 1'b1;
  order_watch_on = 1'b1;
  kept_watch_on = 1'b1;

  reached = 0;
  for (int trial = 0; trial < 8 && reached < 2; trial++) kept_pd_trial(RfmThresh, 2 + trial, reached);
  $display("power-down phase: %0d of the trials reached the case", reached);
  check(reached >= 1, "scenario not reached: no power-down inside a kept RFMSB name");
  check(u_dimm0.violations_of("RH_BLOCK") == 0, "ACT to a bank at BLOCK_THRESH");
  power_timers(0, 0);
  kept_watch_on = 1'b0;
  order_watch_on = 1'b0;
  rfm_ended_on = 1'b0;
endtask

// Two indices wait while the lower one needs several RFMSB in a row. Counts gathered with the
// thresholds off leave bank 22 (index 2) at 15 and bank 3 (index 3) at 13. RFM_THRESH 13 with
// RFM_DEC 1 then names index 2 three times, each RFMSB 2 tRFC_sb after the one before, while
// bank 3 starts a new stretch after every decrement walk. Its bound counts t_M as tRFC_sb,
// because the request names index 2, the index of M. The slot monitor judges the bound, and
// the case is reached when the named index raised a stretch's bound above the one that a t_M
// of tREFSBRD gives.
task automatic test_rh_rfm_named_gap();
  localparam int unsigned RfmThresh = 13;
  int unsigned reached;
  int unsigned rfmsb_low;
  int unsigned rfmsb_high;
  bit high_seen;
  longint prev_maint;
  mirror_row_hammer_reset();
  cfg.ref_enable = 1'b0;
  bring_up();
  program_page(0, 8);
  for (int b = 0; b < NumBanks; b++) order_reads[b] = 0;
  for (int n = 0; n < 8; n++) begin
    send(n % NumPorts, line_write(n % NumPorts, order_line(22, n), 8'(n)));
    send(n % NumPorts, line_write(n % NumPorts, order_line(3, n), 8'(n)));
    drain();
  end
  order_hammer_to(22, RfmThresh + 2);
  order_hammer_to(3, RfmThresh);
  rfm_ended_on = 1'b1;
  order_watch_on = 1'b1;
  program_row_hammer(RfmThresh, 0, 0, 1, 1'b1);
  wait_cycles(800);

  // RFMSB 2 until bank 22 is below the threshold, then RFMSB 3
  rfmsb_low = 0;
  rfmsb_high = 0;
  high_seen = 1'b0;
  foreach (order_events[i]) begin
    if (order_events[i].cmd != CMD_RFMSB) continue;
    if (order_events[i].ba == 2) begin
      rfmsb_low++;
      check(!high_seen, $sformatf("RFMSB 2 in cycle %0d after RFMSB 3", order_events[i].cycle));
    end else if (order_events[i].ba == 3) begin
      rfmsb_high++;
      high_seen = 1'b1;
    end
  end
  check(rfmsb_low == 3 && rfmsb_high == 1, $sformatf("%0d RFMSB 2 and %0d RFMSB 3, expected 3 and 1",
                                                     rfmsb_low, rfmsb_high));

  // Stretches of bank 3 whose bound the named index raised
  reached = 0;
  foreach (rfm_ended[i]) begin
    longint loose;
    if (rfm_ended[i].sc != 0 || rfm_ended[i].bank != 3 || rfm_ended[i].exempt) continue;
    prev_maint = -1;
    foreach (order_events[k])
      if (order_events[k].cmd != CMD_PRE && order_events[k].cycle < rfm_ended[i].first)
        prev_maint = order_events[k].cycle;
    if (prev_maint < 0) continue;
    loose = rfm_ended[i].start + order_t_rfm(8);
    if (prev_maint + (cfg.tim[19] + 7) / 8 + 4 > loose) loose = prev_maint + (cfg.tim[19] + 7) / 8 + 4;
    $display("bank 3 stretch from %0d, previous REF or RFM in %0d, served in %0d, bound %0d, %0d with tREFSBRD",
             rfm_ended[i].first, prev_maint, rfm_ended[i].served, rfm_ended[i].deadline, loose);
    if (rfm_ended[i].deadline > loose) reached++;
  end
  check(reached > 0, "scenario not reached: no stretch of bank 3 judged with the t_M of the named index");
  check(u_dimm0.violations_of("RH_BLOCK") == 0, "ACT to a bank at BLOCK_THRESH");
  order_watch_on = 1'b0;
  rfm_ended_on = 1'b0;
endtask

// An urgent refresh meets ACTs to the banks it covers in the same cycle: every expiry is urgent
// (POSTPONE 1) while random misses keep ACTs coming to every bank. The DIMM model flags an ACT
// or CAS inside the refresh's banks.
task automatic test_ref_act_same_cycle();
  mirror_row_hammer_reset();
  cfg.ref_enable = 1'b0;
  bring_up();
  program_page(0, 2);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = 0;
    master[p].addr_hi = 64'h100_0000;
    master[p].pct_long = 0;
    master[p].pct_partial_strb = 10;
  end
  program_refresh_mode(1'b1, 240, 1, 0);
  random_traffic(Edge ? 1200 : 2000, 30);
  drain();
  for (int s = 0; s < NumSc; s++) begin
    $display("sc%0d: %0d REFSB, %0d cycles with an ACT and a REFSB", s, refsb_seen[s], act_with_refsb[s]);
    check(act_with_refsb[s] > 0, $sformatf("scenario not reached on sc%0d: no ACT in a REFSB cycle", s));
  end
  wait_cycles(100);
  program_refresh_mode(1'b0, 240, 1, 0);
  random_traffic(Edge ? 600 : 1000, 30);
  drain();
  check(refab_seen[0] > 0 && refab_seen[1] > 0, "no REFAB in all-bank mode");
endtask

// ---------------------------------------------------------------------------
// Arbiter
// ---------------------------------------------------------------------------

// A random line of subchannel 0 in one of 64 rows from row_base
function longint unsigned random_sc0_line(int unsigned row_base);
  return cfg.line_of(0, test_rng.range(7), test_rng.range(3), row_base + test_rng.range(63),
                     test_rng.range(row_lines() - 1));
endfunction

// Every port reads subchannel 0 with the same random pattern, enough to keep its read queue
// full, each at its own QoS with aging and caps off. QoS only orders the grants into the
// queue, so a port completes at least as many lines as every port of lower QoS, and the
// top-QoS port more than an even share.
// QoS 3, 7, 11 and 15 for four ports, and 1, 3 and so on to 15 for eight
function bit [3:0] qos_of_port(int p);
  return (NumPorts > 4) ? 4'(2 * p + 1) : 4'(4 * p + 3);
endfunction

task automatic test_arb_qos();
  localparam int unsigned Warmup = 1000;
  localparam int unsigned Window = 6000;
  int unsigned caps[MaxPorts];
  int unsigned start_count[MaxPorts];
  int unsigned done[MaxPorts];
  int unsigned total;
  cfg.set_reference_refresh();
  bring_up();
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(0, 0, caps);
  for (int c = 0; c < int'(Warmup + Window); c++) begin
    if (c == int'(Warmup)) for (int p = 0; p < MaxPorts; p++) start_count[p] = sb.rd_done[p];
    for (int p = 0; p < int'(NumPorts); p++)
    if (master[p].ar_q.size() < 4)
      send(p, qos_read(p, random_sc0_line(17'h400), qos_of_port(p), 8'(test_rng.range(7))));
    @(posedge clk);
  end
  total = 0;
  for (int p = 0; p < int'(NumPorts); p++) begin
    done[p] = sb.rd_done[p] - start_count[p];
    total += done[p];
  end
  drain(400_000);
  for (int p = 0; p < int'(NumPorts); p++)
  $display("port %0d QoS %0d: %0d of %0d lines in %0d cycles (%0.1f%%)", p, qos_of_port(p), done[p],
           total, Window, 100.0 * real'(done[p]) / real'(total + 1));
  check(total > Window / 4, $sformatf("only %0d lines in %0d cycles", total, Window));
  check(done[0] * NumPorts < total, "scenario not reached: the lowest-QoS port was not held back");
  for (int p = 1; p < int'(NumPorts); p++)
  check(done[p] >= done[p-1], $sformatf("port %0d at QoS %0d completed %0d lines, port %0d at QoS %0d %0d",
                                        p, qos_of_port(p), done[p], p - 1, qos_of_port(p - 1), done[p-1]));
  check(done[NumPorts-1] * NumPorts > total, $sformatf(
        "top-QoS port completed %0d of %0d lines, no more than an even share", done[NumPorts-1], total));
endtask

// Port 0 writes one line at a time at QoS 0 while the other ports keep the write queue of
// subchannel 0 full at QoS 15. B follows the insertion of the line, so it shows the grant.
// With aging on, the head is aged AGE_LIMIT cycles after it reaches the head of its FIFO and is
// granted within the next 2 x NumPorts + 1 cycles in which a write entry is free. Only writes
// wait, and every WR on the subchannel frees an entry, so the grant comes by the
// (2 x NumPorts + 1)th WR after the head is aged.
// The edge build's one other port cannot outrun a queue that drains over all 32 banks, so
// there its writes go to random rows of two banks, which drain one WR per row cycle each.
function longint unsigned slow_sc0_line(int unsigned row_base);
  return cfg.line_of(0, test_rng.range(1) ? 1 : 6, 2, row_base + test_rng.range(63),
                     test_rng.range(row_lines() - 1));
endfunction

localparam int unsigned AgeToHead = 8;  // AW handshake to the head of the FIFO, allowance
localparam int unsigned AgeGrantToB = 8;  // entry freed to B handshake, allowance

task automatic arb_age_phase(int unsigned age_limit, int unsigned cycles, output longint worst,
                             output int unsigned judged);
  int unsigned caps[MaxPorts];
  cmb_axi_burst low[$];
  cmb_axi_burst current;
  longint excess;
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(age_limit, 0, caps);
  wr_log[0].delete();
  wr_log_on = 1'b1;
  current = null;
  for (int c = 0; c < int'(cycles); c++) begin
    for (int p = 1; p < int'(NumPorts); p++)
    if (master[p].aw_q.size() < 4) begin
      cmb_axi_burst b;
      b = line_write(p, Edge ? slow_sc0_line(17'h500) : random_sc0_line(17'h500), 8'(test_rng.range(7)));
      b.qos = 4'hF;
      send(p, b);
    end
    // Stop well before the end, so every judged write waits behind a full queue
    if ((current == null || current.b_time >= 0) && c < int'(cycles) - 1000) begin
      current = line_write(0, random_sc0_line(17'h600), 8'h1);
      current.qos = 4'h0;
      low.push_back(current);
      send(0, current);
    end
    @(posedge clk);
  end
  drain(400_000);
  wr_log_on = 1'b0;

  worst = 0;
  judged = 0;
  excess = 0;
  foreach (low[i]) begin
    longint aged;
    longint limit;
    int unsigned frees;
    if (low[i].b_time < 0) continue;
    if (low[i].b_time - low[i].addr_time > worst) worst = low[i].b_time - low[i].addr_time;
    if (age_limit == 0) continue;
    aged = low[i].addr_time + AgeToHead + age_limit;
    limit = -1;
    frees = 0;
    foreach (wr_log[0][j])
    if (wr_log[0][j] >= aged) begin
      frees++;
      if (frees == 2 * NumPorts + 1) begin
        limit = wr_log[0][j] + AgeGrantToB;
        break;
      end
    end
    if (limit < 0) continue;
    judged++;
    if (low[i].b_time > limit) begin
      if (low[i].b_time - limit > excess) excess = low[i].b_time - limit;
      check(1'b0, $sformatf("QoS 0 write AW at %0d got B at %0d, bound %0d (AGE_LIMIT %0d, %0d WR)",
                            low[i].addr_time, low[i].b_time, limit, age_limit, 2 * NumPorts + 1));
    end
  end
  $display("AGE_LIMIT %0d: %0d QoS 0 writes, worst AW to B %0d cycles, %0d judged, worst excess over the bound %0d",
           age_limit, low.size(), worst, judged, excess);
endtask

task automatic test_arb_aging();
  localparam int unsigned AgeLimit = 128;
  longint worst_off;
  longint worst_on;
  int unsigned judged_off;
  int unsigned judged_on;
  cfg.set_reference_refresh();
  bring_up();
  arb_age_phase(0, 5000, worst_off, judged_off);
  arb_age_phase(AgeLimit, 5000, worst_on, judged_on);
  check(judged_on >= 10, $sformatf("scenario not reached: only %0d writes judged", judged_on));
  check(worst_off > 2 * AgeLimit, $sformatf(
        "scenario not reached: without aging the QoS 0 port waited at most %0d cycles", worst_off));
endtask

// Every port reads random lines of both subchannels at one QoS. A cap on port 0 holds it to
// CAP_LINES per window. It holds back only port 0, so the other ports take what is left, up
// to what they reach with port 0 idle (in the edge build one port, whose 32 outstanding reads
// limit it). With caps off port 0 recovers.
task automatic arb_cap_phase(int unsigned window, int unsigned lines0, bit port0_on, int cycles,
                             output int unsigned done[MaxPorts]);
  int unsigned caps[MaxPorts];
  int unsigned start_count[MaxPorts];
  foreach (caps[p]) caps[p] = 0;
  caps[0] = lines0;
  program_arbiter(0, window, caps);
  for (int p = 0; p < MaxPorts; p++) start_count[p] = sb.rd_done[p];
  for (int c = 0; c < cycles; c++) begin
    for (int p = port0_on ? 0 : 1; p < int'(NumPorts); p++)
    if (master[p].ar_q.size() < 4)
      send(p, qos_read(p, {test_rng.next(), test_rng.next()} % 64'h100_0000, 4'h8, 8'(test_rng.range(7))));
    @(posedge clk);
  end
  for (int p = 0; p < MaxPorts; p++) done[p] = sb.rd_done[p] - start_count[p];
  drain(400_000);
endtask

function int unsigned others_sum(int unsigned done[MaxPorts]);
  int unsigned sum;
  sum = 0;
  for (int p = 1; p < int'(NumPorts); p++) sum += done[p];
  return sum;
endfunction

task automatic test_arb_cap();
  localparam int unsigned Window = 256;
  localparam int unsigned Cycles = 7680;
  int unsigned free_run[MaxPorts];
  int unsigned capped[MaxPorts];
  int unsigned alone[MaxPorts];
  int unsigned again[MaxPorts];
  int unsigned cap_lines;
  int unsigned total_free;
  int unsigned rest;
  int unsigned expected;
  cfg.set_reference_refresh();
  bring_up();
  arb_cap_phase(0, 0, 1'b1, Cycles, free_run);
  // A quarter of what port 0 took uncapped
  cap_lines = free_run[0] * Window / Cycles / 4;
  if (cap_lines < 2) cap_lines = 2;
  arb_cap_phase(Window, cap_lines, 1'b1, Cycles, capped);
  arb_cap_phase(0, 0, 1'b0, Cycles, alone);
  arb_cap_phase(0, 0, 1'b1, Cycles, again);
  total_free = free_run[0] + others_sum(free_run);
  for (int p = 0; p < int'(NumPorts); p++)
  $display("port %0d reads: %0d uncapped, %0d with port 0 capped at %0d per %0d cycles, %0d with port 0 idle, %0d caps off",
           p, free_run[p], capped[p], cap_lines, Window, alone[p], again[p]);
  rest = total_free > capped[0] ? total_free - capped[0] : 0;
  expected = others_sum(alone) < rest ? others_sum(alone) : rest;
  $display("other ports with port 0 capped: %0d lines, expected at least 90%% of %0d (the rest %0d, alone %0d)",
           others_sum(capped), expected, rest, others_sum(alone));
  check(capped[0] <= (Cycles / Window + 2) * cap_lines, $sformatf(
        "capped port 0 got %0d lines, at most %0d allowed", capped[0], (Cycles / Window + 2) * cap_lines));
  check(capped[0] * 10 >= (Cycles / Window) * cap_lines * 8, $sformatf(
        "capped port 0 got %0d lines, far below its cap of %0d", capped[0], (Cycles / Window) * cap_lines));
  check(others_sum(capped) * 10 >= expected * 9, $sformatf(
        "the other ports took %0d lines with port 0 capped, expected at least 90%% of %0d",
        others_sum(capped), expected));
  check(again[0] * 10 >= free_run[0] * 8, "port 0 did not recover with caps off");
endtask

// Port 0 writes four bytes of one line at a time at QoS 0 while the other ports keep both queues
// of subchannel 0 full at QoS 0, and the scrubber walks the lines of both subchannels. A
// partial write and a scrub need a free read entry and a free write entry together, which the
// load takes as soon as they free, so only aging brings them in.
localparam int unsigned AgedLimit = 64;
localparam int unsigned AgedScrubInterval = 20;
localparam int unsigned AgedCycles = 6000;
localparam int unsigned AgedOpen = 40;
localparam int unsigned AgedReadFree = 8;  // read data back to its entry freed, allowance

// Cycles of read data on subchannel 0; each line of it frees a read entry
bit     aged_rdata_on = 1'b0;
longint aged_rdata[$];

always begin
  @(negedge clk);
  #0.05;
  if (aged_rdata_on && phy_rddata_valid[0] === 1'b1) aged_rdata.push_back(cycle);
end

// First read entry and first write entry of subchannel 0 freed after cycle t, -1 if none came
function longint aged_next_read(longint t);
  foreach (aged_rdata[j]) if (aged_rdata[j] + AgedReadFree > t) return aged_rdata[j] + AgedReadFree;
  return -1;
endfunction

function longint aged_next_write(longint t);
  foreach (wr_log[0][j]) if (wr_log[0][j] > t) return wr_log[0][j];
  return -1;
endfunction

// An aged head waits for at most 2 x NumPorts other aged heads, each granted as soon as the
// queues it needs have room, and then needs a read and a write entry itself. We let each of
// those 2 x NumPorts + 1 grants wait for a fresh entry of both kinds, plus a cycle to grant,
// plus rotation cycles for a capped port waiting for a cycle in which the last-line rotation
// allows subchannel 0. -1 if the run ended first.
function longint aged_grant_by(longint aged, int unsigned rotation = 0);
  longint t;
  t = aged;
  for (int k = 0; k < int'(2 * NumPorts + 1); k++) begin
    longint read_at;
    longint write_at;
    read_at = aged_next_read(t);
    write_at = aged_next_write(t);
    if (read_at < 0 || write_at < 0) return -1;
    t = ((read_at > write_at) ? read_at : write_at) + 1 + rotation;
  end
  return t;
endfunction

// Fewest lines the scrubber must have been granted by cycle last. Each request is presented
// INTERVAL cycles after the previous grant. On an idle subchannel it is the only candidate and
// goes in the cycle after, and on subchannel 0 it is aged AGE_LIMIT cycles after it is presented.
// The first request is allowed the 30 cycles of a traffic enable beyond its INTERVAL.
function int unsigned aged_scrub_due(longint start, longint last, int unsigned rotation = 0);
  longint presented;
  longint granted;
  int unsigned lines;
  presented = start + 30 + AgedScrubInterval;
  lines = 0;
  while (1) begin
    cmb_dram_addr_t a;
    a = cfg.map_line(lines);
    if (a.sc == 0) granted = aged_grant_by(presented + AgedLimit, rotation);
    else granted = presented + 1;
    if (granted < 0 || granted > last) break;
    lines++;
    presented = granted + AgedScrubInterval;
  end
  return lines;
endfunction

// A single-line burst of the load to rows 0 to 3 of a random bank of subchannel 0
function cmb_axi_burst aged_load_burst(int p, bit write);
  cmb_axi_burst b;
  longint unsigned line;
  line = cfg.line_of(0, test_rng.range(NumBg - 1), test_rng.range(3), test_rng.range(3),
                     test_rng.range(row_lines() - 1));
  b = write ? line_write(p, line, 8'(test_rng.range(7))) : line_read(p, line, 8'(test_rng.range(7)));
  b.qos = 4'h0;
  b.lock = 1'b0;
  return b;
endfunction

function bit aged_burst_done(cmb_axi_burst b);
  return b.write ? b.b_time >= 0 : b.r_seen >= b.beats;
endfunction

// Ports 1 and up keep AgedOpen bursts open each, port 0 one partial write at a time
task automatic aged_partial_run(ref cmb_axi_burst partial[$], input int unsigned cycles,
                                output int unsigned load_done);
  cmb_axi_burst load[MaxPorts][$];
  cmb_axi_burst current;
  bit next_write[MaxPorts];
  foreach (next_write[p]) next_write[p] = (p % 2 == 1);
  load_done = 0;
  current = null;
  for (int c = 0; c < int'(cycles); c++) begin
    for (int p = 1; p < int'(NumPorts); p++) begin
      for (int k = load[p].size() - 1; k >= 0; k--)
      if (aged_burst_done(load[p][k])) begin
        load[p].delete(k);
        load_done++;
      end
      while (load[p].size() < AgedOpen) begin
        load[p].push_back(aged_load_burst(p, next_write[p]));
        send(p, load[p][$]);
        next_write[p] = !next_write[p];
      end
    end
    if (current == null || current.b_time >= 0) begin
      int unsigned n;
      n = partial.size();
      current = master[0].make(1'b1, (cfg.line_of(0, 1, 1, 9, n % row_lines()) << 6) + 4 * (n % 16),
                               1, 2, BURST_INCR, 8'h1);
      current.compute();
      master[0].fill_data(current, 0);
      current.qos = 4'h0;
      current.lock = 1'b0;
      partial.push_back(current);
      send(0, current);
    end
    @(posedge clk);
  end
endtask

task automatic test_arb_aged_partial();
  cmb_axi_burst partial[$];
  int unsigned caps[MaxPorts];
  int unsigned load_done;
  int unsigned scrub_addr;
  int unsigned scrub_due;
  int unsigned judged;
  longint start;
  longint read_at;
  longint worst;
  longint worst_limit;
  cycle_budget = 100_000;
  cfg.capacity = 64'd1 << 20;
  sb.mem.capacity = cfg.capacity;
  cfg.ref_enable = 1'b0;
  bring_up();
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(AgedLimit, 0, caps);
  aged_rdata.delete();
  wr_log[0].delete();
  aged_rdata_on = 1'b1;
  wr_log_on = 1'b1;
  apb.write(RegScrubCtrl, (AgedScrubInterval << 16) | 1);
  start = cycle;

  aged_partial_run(partial, AgedCycles, load_done);
  read_at = cycle;
  apb.read(RegScrubAddr, scrub_addr);
  drain();
  aged_rdata_on = 1'b0;
  wr_log_on = 1'b0;
  apb.write(RegScrubCtrl, AgedScrubInterval << 16);

  // AW to B: 8 cycles to the head of the FIFO, AGE_LIMIT to age, the grant, then 8 cycles to
  // the B handshake
  worst = 0;
  worst_limit = 0;
  judged = 0;
  foreach (partial[i]) begin
    longint granted;
    longint limit;
    if (partial[i].b_time - partial[i].addr_time > worst) worst = partial[i].b_time - partial[i].addr_time;
    granted = aged_grant_by(partial[i].addr_time + AgeToHead + AgedLimit);
    if (granted < 0) continue;
    limit = granted + AgeGrantToB;
    judged++;
    if (limit - partial[i].addr_time > worst_limit) worst_limit = limit - partial[i].addr_time;
    check(partial[i].b_time <= limit, $sformatf(
          "partial write %0d: AW at %0d, B at %0d (%0d cycles), bound %0d (%0d cycles)", i,
          partial[i].addr_time, partial[i].b_time, partial[i].b_time - partial[i].addr_time,
          limit, limit - partial[i].addr_time));
  end
  scrub_due = aged_scrub_due(start, read_at);
  $display("arb_aged_partial: %0d partial writes, worst AW to B %0d cycles, %0d judged, largest bound %0d cycles, %0d load bursts done",
           partial.size(), worst, judged, worst_limit, load_done);
  $display("arb_aged_partial: SCRUB_ADDR %0d after %0d cycles, at least %0d due", scrub_addr,
           read_at - start, scrub_due);
  check(judged >= 2, $sformatf("scenario not reached: %0d partial writes judged", judged));
  check(scrub_addr >= scrub_due, $sformatf("scrubber at line %0d after %0d cycles, at least %0d due",
                                           scrub_addr, read_at - start, scrub_due));

  // Read back of the partial lines
  foreach (partial[i]) send(0, line_read(0, partial[i].addr >> 6, 8'h2));
  drain();
endtask

// The traffic of arb_aged_partial with port 0 capped at one line per window, so port 0 always
// has fewer lines left than there are subchannels. Until the partial write holds the turn, the
// rotation allows subchannel 0 in one cycle of every NumSc, and once it does, subchannel 0 takes
// the window's line first. A partial write aged while its window still has its line is therefore
// granted within the turn bound of arb_aged_partial plus NumSc - 1 rotation cycles for each
// grant. A partial write whose window has no line left is judged from the start of the next
// window. The first phase has windows of
// 4095 cycles, and the second short ones, so that many partial writes meet a window start.
localparam int unsigned AgedCapLines = 1;
localparam int unsigned AgedCapTail = 600;
localparam int unsigned AgedCapPhases = 2;
localparam int unsigned AgedCapWindow[AgedCapPhases] = '{4095, 160};
localparam int unsigned AgedCapWindows[AgedCapPhases] = '{4, 100};

task automatic aged_cap_phase(int unsigned phase, ref cmb_axi_burst all[$],
                              output longint run_start, output longint run_end);
  cmb_axi_burst partial[$];
  int unsigned caps[MaxPorts];
  int unsigned per_window[longint];
  int unsigned window;
  int unsigned load_done;
  int unsigned judged;
  int unsigned held;
  int unsigned unplaced;
  longint first;
  longint worst;
  longint worst_judged;
  longint worst_wait;
  longint wait_bound;
  longint begun;
  string counts;
  window = AgedCapWindow[phase];
  foreach (caps[p]) caps[p] = 0;
  caps[0] = AgedCapLines;
  program_arbiter(AgedLimit, window, caps);

  // WINDOW is in force from the cycle after the write's access cycle, and the first window
  // starts in the cycle after that
  first = apb.access_cycle + 2;
  run_start = cycle;
  aged_partial_run(partial, int'(first + AgedCapWindows[phase] * window + AgedCapTail - cycle),
                   load_done);
  run_end = cycle;
  drain();
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(AgedLimit, 0, caps);

  // Bound of each partial write, from its aging or from the start of the first window after
  // the one in which the write before it got its B
  worst = 0;
  worst_judged = 0;
  worst_wait = 0;
  wait_bound = 0;
  judged = 0;
  held = 0;
  foreach (partial[i]) begin
    longint from;
    longint granted;
    longint limit;
    if (partial[i].b_time - partial[i].addr_time > worst) worst = partial[i].b_time - partial[i].addr_time;
    from = partial[i].addr_time + AgeToHead + AgedLimit;
    if (i > 0) begin
      longint used;
      longint next_start;
      used = (partial[i-1].b_time - first) / window;
      next_start = first + (used + 1) * window + 1;
      if (from < next_start) begin
        from = next_start;
        held++;
      end
    end
    granted = aged_grant_by(from, NumSc - 1);
    if (granted < 0 || granted > run_end) continue;
    limit = granted + AgeGrantToB;
    judged++;
    if (partial[i].b_time - partial[i].addr_time > worst_judged)
      worst_judged = partial[i].b_time - partial[i].addr_time;
    if (partial[i].b_time - from > worst_wait) begin
      worst_wait = partial[i].b_time - from;
      wait_bound = limit - from;
    end
    check(partial[i].b_time <= limit, $sformatf(
          "window %0d, partial write %0d: AW at %0d, judged from %0d, B at %0d (%0d cycles after AW, %0d after the judged start), bound %0d (%0d after the judged start)",
          window, i, partial[i].addr_time, from, partial[i].b_time,
          partial[i].b_time - partial[i].addr_time, partial[i].b_time - from, limit, limit - from));
  end

  // Lines per window. A partial write is granted between AgeGrantToB cycles before its B and
  // the cycle before it, and is counted in a window only when all of that span lies inside,
  // a cycle clear of either edge.
  unplaced = 0;
  begun = 0;
  foreach (partial[i]) begin
    longint low;
    longint high;
    longint k;
    low = partial[i].b_time - AgeGrantToB;
    if (low <= partial[i].addr_time) low = partial[i].addr_time + 1;
    high = partial[i].b_time - 1;
    k = (low - first) / window;
    if ((partial[i].b_time - first) / window + 1 > begun)
      begun = (partial[i].b_time - first) / window + 1;
    if (low - 1 >= first + k * window && high + 1 < first + (k + 1) * window)
      per_window[k] = per_window.exists(k) ? per_window[k] + 1 : 1;
    else unplaced++;
  end
  counts = "";
  for (longint k = 0; k < begun; k++) begin
    int unsigned lines;
    lines = per_window.exists(k) ? per_window[k] : 0;
    if (k < 12) counts = {counts, $sformatf(" %0d", lines)};
    check(lines <= AgedCapLines, $sformatf("window %0d from cycle %0d: port 0 granted %0d lines, cap %0d",
                                           k, first + k * window, lines, AgedCapLines));
  end
  check(partial.size() <= begun * AgedCapLines, $sformatf(
        "%0d partial writes granted by the end of window %0d, cap %0d per window", partial.size(),
        begun - 1, AgedCapLines));

  $display("arb_aged_partial_cap, CAP_WINDOW %0d: %0d partial writes, worst AW to B %0d cycles, %0d judged (%0d from a window start), worst judged %0d cycles, %0d load bursts done",
           window, partial.size(), worst, judged, held, worst_judged, load_done);
  $display("arb_aged_partial_cap, CAP_WINDOW %0d: longest judged start to B %0d cycles, bound %0d there",
           window, worst_wait, wait_bound);
  $display("arb_aged_partial_cap, CAP_WINDOW %0d: port 0 lines in the first windows from cycle %0d:%s, %0d windows, %0d writes across an edge",
           window, first, counts, begun, unplaced);
  check(judged >= 2 && judged * 4 >= AgedCapWindows[phase], $sformatf(
        "scenario not reached: CAP_WINDOW %0d, %0d partial writes judged", window, judged));
  check(held >= 1, $sformatf(
        "scenario not reached: CAP_WINDOW %0d, %0d partial writes held to a new window", window,
        held));
  foreach (partial[i]) all.push_back(partial[i]);
endtask

task automatic test_arb_aged_partial_cap();
  cmb_axi_burst partial[$];
  int unsigned caps[MaxPorts];
  int unsigned scrub_addr;
  int unsigned scrub_due;
  longint start;
  longint run_start;
  longint run_end;
  cycle_budget = 200_000;
  cfg.capacity = 64'd1 << 20;
  sb.mem.capacity = cfg.capacity;
  cfg.ref_enable = 1'b0;
  bring_up();
  aged_rdata.delete();
  wr_log[0].delete();
  aged_rdata_on = 1'b1;
  wr_log_on = 1'b1;
  apb.write(RegScrubCtrl, (AgedScrubInterval << 16) | 1);
  start = cycle;

  // The scrubber's pace is judged over the first phase, whose load runs without a break
  for (int phase = 0; phase < int'(AgedCapPhases); phase++) begin
    aged_cap_phase(phase, partial, run_start, run_end);
    if (phase == 0) begin
      apb.read(RegScrubAddr, scrub_addr);
      scrub_due = aged_scrub_due(start, run_end, NumSc - 1);
      $display("arb_aged_partial_cap: SCRUB_ADDR %0d after %0d cycles, at least %0d due",
               scrub_addr, run_end - start, scrub_due);
      check(scrub_addr >= scrub_due, $sformatf(
            "scrubber at line %0d after %0d cycles, at least %0d due", scrub_addr, run_end - start,
            scrub_due));
    end
  end
  aged_rdata_on = 1'b0;
  wr_log_on = 1'b0;
  apb.write(RegScrubCtrl, AgedScrubInterval << 16);
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(0, 0, caps);

  // Read back of the partial lines
  foreach (partial[i]) send(0, line_read(0, partial[i].addr >> 6, 8'h2));
  drain();
endtask

// The traffic of arb_aged_partial with port 0 capped in windows of 64 cycles, while port 0 also
// keeps AgedSpreadOpen single-line reads open at QoS 15 to subchannels 1 and up, so its own
// reads compete with its partial write for the lines of every window. The first phase gives
// port 0 one line per window and the second NumSc.
//
// Each partial write is judged from its aging, or from the start of the next window when the
// write before it got its B in the window of its aging. The turn bound of arb_aged_partial_cap
// holds for a window that still has a line for subchannel 0. Port 0 has lines waiting for every
// subchannel. Once the partial write holds the turn, subchannel 0 takes port 0's last lines
// first, and a window whose rotation starts at subchannel 0 comes once in NumSc windows, so we
// let its lines go to the other subchannels for at most NumSc whole windows.
localparam int unsigned AgedSpreadWindow = 64;
localparam int unsigned AgedSpreadOpen = 8;
localparam int unsigned AgedSpreadPhases = 2;
localparam int unsigned AgedSpreadLines[AgedSpreadPhases] = '{1, NumSc};

function cmb_axi_burst aged_spread_read(int unsigned slot);
  cmb_axi_burst b;
  longint unsigned line;
  line = cfg.line_of(1 + test_rng.range(NumSc - 2), test_rng.range(NumBg - 1), test_rng.range(3),
                     test_rng.range(3), test_rng.range(row_lines() - 1));
  b = line_read(0, line, 8'(8'h10 + slot));
  b.qos = 4'hF;
  b.lock = 1'b0;
  return b;
endfunction

// The load and partial writes of aged_partial_run, and port 0's reads to the other subchannels
task automatic aged_spread_run(ref cmb_axi_burst partial[$], ref cmb_axi_burst reads[$],
                               input int unsigned cycles, output int unsigned load_done);
  cmb_axi_burst load[MaxPorts][$];
  cmb_axi_burst spread[AgedSpreadOpen];
  cmb_axi_burst current;
  bit next_write[MaxPorts];
  foreach (next_write[p]) next_write[p] = (p % 2 == 1);
  foreach (spread[k]) spread[k] = null;
  load_done = 0;
  current = null;
  for (int c = 0; c < int'(cycles); c++) begin
    for (int p = 1; p < int'(NumPorts); p++) begin
      for (int k = load[p].size() - 1; k >= 0; k--)
      if (aged_burst_done(load[p][k])) begin
        load[p].delete(k);
        load_done++;
      end
      while (load[p].size() < AgedOpen) begin
        load[p].push_back(aged_load_burst(p, next_write[p]));
        send(p, load[p][$]);
        next_write[p] = !next_write[p];
      end
    end

    foreach (spread[k])
    if (spread[k] == null || aged_burst_done(spread[k])) begin
      spread[k] = aged_spread_read(k);
      reads.push_back(spread[k]);
      send(0, spread[k]);
    end

    if (current == null || current.b_time >= 0) begin
      int unsigned n;
      n = partial.size();
      current = master[0].make(1'b1, (cfg.line_of(0, 1, 1, 9, n % row_lines()) << 6) + 4 * (n % 16),
                               1, 2, BURST_INCR, 8'h1);
      current.compute();
      master[0].fill_data(current, 0);
      current.qos = 4'h0;
      current.lock = 1'b0;
      partial.push_back(current);
      send(0, current);
    end
    @(posedge clk);
  end
endtask

task automatic aged_spread_phase(int unsigned phase, ref cmb_axi_burst all[$],
                                 output longint run_end);
  cmb_axi_burst partial[$];
  cmb_axi_burst reads[$];
  cmb_axi_burst lines_of[$];
  int unsigned caps[MaxPorts];
  int unsigned per_window[longint];
  int unsigned done_by[longint];
  int unsigned cap_lines;
  int unsigned window;
  int unsigned load_done;
  int unsigned judged;
  int unsigned held;
  int unsigned open;
  int unsigned unplaced;
  int unsigned most;
  int unsigned reads_done;
  longint sum;
  longint first;
  longint worst;
  longint worst_limit;
  longint begun;
  string counts;
  window = AgedSpreadWindow;
  cap_lines = AgedSpreadLines[phase];
  foreach (caps[p]) caps[p] = 0;
  caps[0] = cap_lines;
  program_arbiter(AgedLimit, window, caps);

  // WINDOW is in force from the cycle after the write's access cycle, and the first window
  // starts in the cycle after that
  first = apb.access_cycle + 2;
  aged_spread_run(partial, reads, AgedCycles, load_done);
  run_end = cycle;

  // The caps stay on through the drain, so that every line is counted against them
  drain();
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(AgedLimit, 0, caps);

  // AW to B of each partial write
  worst = 0;
  worst_limit = 0;
  judged = 0;
  held = 0;
  open = 0;
  foreach (partial[i]) begin
    longint from;
    longint granted;
    longint limit;
    if (partial[i].b_time < 0) begin
      open++;
      continue;
    end
    if (partial[i].b_time - partial[i].addr_time > worst) worst = partial[i].b_time - partial[i].addr_time;
    from = partial[i].addr_time + AgeToHead + AgedLimit;
    if (i > 0) begin
      longint next_start;
      next_start = first + ((partial[i-1].b_time - first) / window + 1) * window + 1;
      if (from < next_start) begin
        from = next_start;
        held++;
      end
    end
    granted = aged_grant_by(from, NumSc - 1);
    if (granted < 0) continue;
    limit = granted + NumSc * window + AgeGrantToB;
    judged++;
    if (limit - partial[i].addr_time > worst_limit) worst_limit = limit - partial[i].addr_time;
    check(partial[i].b_time <= limit, $sformatf(
          "CAP_LINES %0d, partial write %0d: AW at %0d, judged from %0d, B at %0d (%0d cycles after AW), bound %0d (%0d cycles after AW)",
          cap_lines, i, partial[i].addr_time, from, partial[i].b_time,
          partial[i].b_time - partial[i].addr_time, limit, limit - partial[i].addr_time));
  end
  check(open == 0, $sformatf("CAP_LINES %0d: %0d partial writes got no B", cap_lines, open));

  // Port 0 lines per window. A line is granted after its AW or AR handshake and before its B or
  // first R, and a partial write no earlier than AgeGrantToB cycles before its B. Every line
  // that completes before the end of window k was granted in windows 0 to k, and a line whose
  // whole span lies a cycle clear of the edges of one window is counted in that window.
  foreach (partial[i]) lines_of.push_back(partial[i]);
  reads_done = 0;
  foreach (reads[i])
  if (reads[i].first_r_time >= 0) begin
    lines_of.push_back(reads[i]);
    reads_done++;
  end
  unplaced = 0;
  begun = 0;
  foreach (lines_of[i]) begin
    longint done_at;
    longint low;
    longint high;
    longint k;
    done_at = lines_of[i].write ? lines_of[i].b_time : lines_of[i].first_r_time;
    if (done_at < 0) continue;
    low = lines_of[i].addr_time + 1;
    if (lines_of[i].write && done_at - AgeGrantToB > low) low = done_at - AgeGrantToB;
    high = done_at - 1;
    k = (done_at - 1 - first) / window;
    done_by[k] = done_by.exists(k) ? done_by[k] + 1 : 1;
    if (k + 1 > begun) begun = k + 1;
    k = (low - first) / window;
    if (low - 1 >= first + k * window && high + 1 < first + (k + 1) * window)
      per_window[k] = per_window.exists(k) ? per_window[k] + 1 : 1;
    else unplaced++;
  end
  counts = "";
  most = 0;
  sum = 0;
  for (longint k = 0; k < begun; k++) begin
    int unsigned lines;
    lines = per_window.exists(k) ? per_window[k] : 0;
    if (lines > most) most = lines;
    if (k < 12) counts = {counts, $sformatf(" %0d", lines)};
    check(lines <= cap_lines, $sformatf("window %0d from cycle %0d: port 0 granted %0d lines, cap %0d",
                                        k, first + k * window, lines, cap_lines));
    sum += done_by.exists(k) ? done_by[k] : 0;
    check(sum <= (k + 1) * cap_lines, $sformatf(
          "%0d port 0 lines done by the end of window %0d (cycle %0d), cap %0d per window", sum, k,
          first + (k + 1) * window, cap_lines));
  end

  $display("arb_aged_partial_cap_spread, CAP_LINES %0d: %0d partial writes, worst AW to B %0d cycles, %0d judged (%0d from a window start), largest bound %0d cycles, %0d load bursts done",
           cap_lines, partial.size(), worst, judged, held, worst_limit, load_done);
  $display("arb_aged_partial_cap_spread, CAP_LINES %0d: %0d port 0 reads done, port 0 lines in the first windows from cycle %0d:%s, most in one window %0d, %0d windows, %0d lines not placed in one window",
           cap_lines, reads_done, first, counts, most, begun, unplaced);
  check(judged >= 1, $sformatf("scenario not reached: CAP_LINES %0d, no partial write judged",
                               cap_lines));
  check(reads_done * 2 >= AgedCycles / window, $sformatf(
        "scenario not reached: CAP_LINES %0d, %0d port 0 reads done in %0d windows", cap_lines,
        reads_done, AgedCycles / window));
  foreach (partial[i]) all.push_back(partial[i]);
endtask

task automatic test_arb_aged_partial_cap_spread();
  cmb_axi_burst partial[$];
  int unsigned caps[MaxPorts];
  int unsigned scrub_addr;
  int unsigned scrub_due;
  longint start;
  longint run_end;
  cfg.capacity = 64'd1 << 20;
  sb.mem.capacity = cfg.capacity;
  cfg.ref_enable = 1'b0;
  bring_up();
  aged_rdata.delete();
  wr_log[0].delete();
  aged_rdata_on = 1'b1;
  wr_log_on = 1'b1;
  apb.write(RegScrubCtrl, (AgedScrubInterval << 16) | 1);
  start = cycle;

  for (int phase = 0; phase < int'(AgedSpreadPhases); phase++) begin
    aged_spread_phase(phase, partial, run_end);
    if (phase == 0) begin
      apb.read(RegScrubAddr, scrub_addr);
      scrub_due = aged_scrub_due(start, run_end, NumSc - 1);
      $display("arb_aged_partial_cap_spread: SCRUB_ADDR %0d after %0d cycles, at least %0d due",
               scrub_addr, run_end - start, scrub_due);
      check(scrub_addr >= scrub_due, $sformatf(
            "scrubber at line %0d after %0d cycles, at least %0d due", scrub_addr, run_end - start,
            scrub_due));
    end
  end
  aged_rdata_on = 1'b0;
  wr_log_on = 1'b0;
  apb.write(RegScrubCtrl, AgedScrubInterval << 16);
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(0, 0, caps);

  // Read back of the partial lines
  foreach (partial[i]) send(0, line_read(0, partial[i].addr >> 6, 8'h2));
  drain();
endtask

// Port 0, capped at one line per 64-cycle window, keeps eight single-line reads open to the
// last subchannel and writes one line of subchannel 0, a full line in one trial and four bytes
// in the other, each with aging on and off. The first window starts in a cycle c with
// c mod NumSc = 1, or 2 in the two-channel build, so that the cycle numbers of every window
// reach the reads' subchannel before subchannel 0.
localparam int unsigned CapPhaseWindow = 64;
localparam int unsigned CapPhaseAge = 64;
localparam int unsigned CapPhaseOpen = 8;
localparam int unsigned CapPhaseLead = 200;
localparam int unsigned CapPhaseStart = (NumSc > 2) ? 2 : 1;
localparam int unsigned CapPhaseTail = 4;  // windows of reads after the write's B
localparam int unsigned CapPhaseWatch = 32;  // windows past the bound before the caps are lifted
localparam int unsigned CapPhaseLift = 2000;  // cycles allowed for the B after the lift

// Port 0's lines at the DRAM: RD on the reads' subchannel and WR on subchannel 0, with refresh
// and scrub off and no other port sending
bit     cap_phase_on = 1'b0;
longint cap_phase_cas[$];

always begin
  @(negedge clk);
  #0.05;
  if (cap_phase_on)
    for (int k = 0; k < int'(SlotsPerCycle); k++) begin
      if (phy_slot[NumSc-1][k].valid === 1'b1 && phy_slot[NumSc-1][k].cmd == CMD_RD)
        cap_phase_cas.push_back(cycle);
      if (phy_slot[0][k].valid === 1'b1 && phy_slot[0][k].cmd == CMD_WR)
        cap_phase_cas.push_back(cycle);
    end
end

function cmb_axi_burst cap_phase_read(int unsigned slot);
  cmb_axi_burst b;
  longint unsigned line;
  line = cfg.line_of(NumSc - 1, test_rng.range(NumBg - 1), test_rng.range(3), test_rng.range(3),
                     test_rng.range(row_lines() - 1));
  b = line_read(0, line, 8'(8'h10 + slot));
  b.qos = 4'h0;
  b.lock = 1'b0;
  return b;
endfunction

// WINDOW is in force from the cycle after the write's access cycle, and the first window starts
// in the cycle after that. Until that cycle falls right, we clear WINDOW and write it again a
// few cycles later, waiting one cycle longer each time.
task automatic cap_phase_window(output longint first);
  longint start;
  start = -1;
  for (int delay = 0; delay < 4 * int'(NumSc); delay++) begin
    if (delay > 0) begin
      apb.write(RegCapWindow, 0);
      wait_cycles(delay);
    end
    apb.write(RegCapWindow, CapPhaseWindow);
    start = ctrl_cycle(apb.access_cycle) + 2;
    if (start % NumSc == CapPhaseStart) break;
  end
  first = apb.access_cycle + 2;
  check(start % NumSc == CapPhaseStart, $sformatf(
        "scenario not reached: the first window starts in cycle %0d, not in one with c mod %0d = %0d",
        start, NumSc, CapPhaseStart));
endtask

// The write's bound, from Port arbitration and Bandwidth caps. The write reaches the head of its
// FIFO within AgeToHead cycles of its AW handshake. With aging off no subchannel holds a turn
// of port 0, so the head, the only candidate of subchannel 0, whose queues are empty, is
// granted by the first cycle of the first window whose rotation starts at subchannel 0 (window
// k starts at subchannel k mod NumSc). With aging on, the reads may hold the turn of their own
// subchannel and keep the write off until it holds the turn of subchannel 0. It is aged
// AGE_LIMIT cycles after it reaches the head and takes the turn at once, being the only head
// there, and the rotation counts a turn from the next cycle. The turn's head is then granted by
// the first cycle of the first window that starts at subchannel 0. Either way B comes within
// AgeGrantToB cycles of the grant, at most NumSc windows after the head could go.
function longint cap_phase_bound(longint aw, longint first, int unsigned age_limit);
  longint ready;
  longint k;
  ready = aw + AgeToHead + ((age_limit > 0) ? age_limit + 1 : 0);
  k = (ready <= first) ? 0 : (ready - first + CapPhaseWindow - 1) / CapPhaseWindow;
  while (k % NumSc != 0) k++;
  return first + k * CapPhaseWindow + AgeGrantToB;
endfunction

task automatic cap_phase_trial(bit partial, int unsigned age_limit, int unsigned column);
  cmb_axi_burst open[CapPhaseOpen];
  cmb_axi_burst reads[$];
  cmb_axi_burst lines_of[$];
  cmb_axi_burst write;
  cmb_axi_burst back;
  int unsigned per_window[longint];
  int unsigned done_by[longint];
  int unsigned at_dram[longint];
  int unsigned reads_done;
  int unsigned reads_before;
  int unsigned most;
  int unsigned unplaced;
  int unsigned errors_before;
  longint unsigned line;
  longint first;
  longint aw;
  longint b;
  longint bound;
  longint stop;
  longint lifted;
  longint windows;
  longint sum;
  int waited;
  string what;
  string counts;
  if (partial) what = $sformatf("arb_cap_phase, 4-byte write, ARB_AGE %0d", age_limit);
  else what = $sformatf("arb_cap_phase, full-line write, ARB_AGE %0d", age_limit);

  // One line for port 0, the other ports uncapped
  apb.write(RegArbAge, age_limit);
  apb.write(RegCapLines, 1);
  if (NumPorts > 4) apb.write(RegCapLines1, 0);
  cap_phase_window(first);
  cap_phase_cas.delete();
  cap_phase_on = 1'b1;

  line = cfg.line_of(0, 2, 1, 5, column);
  if (partial) begin
    write = master[0].make(1'b1, (line << 6) + 4 * (column % 16), 1, 2, BURST_INCR, 8'h1);
    write.compute();
    master[0].fill_data(write, 0);
  end else write = line_write(0, line, 8'h1);
  write.qos = 4'h0;
  write.lock = 1'b0;

  // Handshake times are taken at the falling edge after the clock edge, one cycle later than
  // apb.access_cycle counts, so the bound is moved on by one to compare with them
  foreach (open[k]) open[k] = null;
  bound = -1;
  stop = -1;
  for (int c = 0; stop < 0 || cycle < stop; c++) begin
    foreach (open[k])
    if (open[k] == null || open[k].r_seen >= open[k].beats) begin
      open[k] = cap_phase_read(k);
      reads.push_back(open[k]);
      send(0, open[k]);
    end
    if (c == int'(CapPhaseLead)) send(0, write);
    if (bound < 0 && write.addr_time >= 0)
      bound = cap_phase_bound(write.addr_time - 1, first, age_limit) + 1;
    if (stop < 0) begin
      if (write.b_time >= 0) stop = write.b_time + CapPhaseTail * CapPhaseWindow;
      else if (bound >= 0 && cycle > bound + CapPhaseWatch * CapPhaseWindow) stop = cycle;
      else if (bound < 0 && c > int'(CapPhaseLead) + 2000) stop = cycle;
    end
    @(posedge clk);
  end

  // Caps off, then the write's B, the reads and the read back
  apb.write(RegCapWindow, 0);
  lifted = apb.access_cycle + 1;
  cap_phase_on = 1'b0;
  waited = 0;
  while (write.b_time < 0 && waited < int'(CapPhaseLift)) begin
    @(posedge clk);
    waited++;
  end
  drain(20_000);

  // AW to B against the bound
  aw = write.addr_time;
  b = write.b_time;
  check(aw >= 0, $sformatf("%s: no AW handshake in %0d cycles", what, CapPhaseLead + 2000));
  if (aw >= 0) begin
    if (b < 0)
      check(1'b0, $sformatf(
            "%s: AW in cycle %0d, no B by the bound %0d cycles after AW, nor in %0d cycles after the caps were lifted %0d cycles after AW",
            what, ctrl_cycle(aw - 1), bound - aw, CapPhaseLift, lifted - aw));
    else if (b >= lifted)
      check(1'b0, $sformatf(
            "%s: AW in cycle %0d, no B by the bound %0d cycles after AW, nor in the %0d cycles up to the lift of the caps, B %0d cycles after the lift",
            what, ctrl_cycle(aw - 1), bound - aw, lifted - aw, b - lifted));
    else
      check(b <= bound, $sformatf("%s: AW in cycle %0d, B %0d cycles after AW, bound %0d", what,
                                  ctrl_cycle(aw - 1), b - aw, bound - aw));
  end

  // Port 0 lines per window up to the lift, as arb_aged_partial_cap_spread counts them
  reads_done = 0;
  reads_before = 0;
  foreach (reads[i])
  if (reads[i].r_seen >= reads[i].beats && reads[i].first_r_time < lifted) begin
    lines_of.push_back(reads[i]);
    reads_done++;
    if (aw >= 0 && reads[i].first_r_time < aw) reads_before++;
  end
  if (b >= 0 && b < lifted) lines_of.push_back(write);
  unplaced = 0;
  foreach (lines_of[i]) begin
    longint done_at;
    longint low;
    longint high;
    longint k;
    done_at = lines_of[i].write ? lines_of[i].b_time : lines_of[i].first_r_time;
    low = lines_of[i].addr_time + 1;
    if (lines_of[i].write && done_at - AgeGrantToB > low) low = done_at - AgeGrantToB;
    high = done_at - 1;
    k = (done_at - 1 - first) / CapPhaseWindow;
    done_by[k] = done_by.exists(k) ? done_by[k] + 1 : 1;
    k = (low - first) / CapPhaseWindow;
    if (low - 1 >= first + k * CapPhaseWindow && high + 1 < first + (k + 1) * CapPhaseWindow)
      per_window[k] = per_window.exists(k) ? per_window[k] + 1 : 1;
    else unplaced++;
  end
  windows = (lifted - first) / CapPhaseWindow;
  counts = "";
  most = 0;
  sum = 0;
  for (longint k = 0; k < windows; k++) begin
    int unsigned lines;
    lines = per_window.exists(k) ? per_window[k] : 0;
    check(lines <= 1, $sformatf("%s: window %0d from cycle %0d holds %0d lines of port 0, cap 1",
                                what, k, ctrl_cycle(first + k * CapPhaseWindow), lines));
    sum += done_by.exists(k) ? done_by[k] : 0;
    check(sum <= k + 1, $sformatf("%s: %0d lines of port 0 done by the end of window %0d, cap 1 per window",
                                  what, sum, k));
  end

  // The same count at the DRAM, where each line's RD or WR follows its grant
  foreach (cap_phase_cas[j]) begin
    longint k;
    k = (cap_phase_cas[j] - 1 - first) / CapPhaseWindow;
    at_dram[k] = at_dram.exists(k) ? at_dram[k] + 1 : 1;
  end
  sum = 0;
  for (longint k = 0; k < windows; k++) begin
    int unsigned lines;
    lines = at_dram.exists(k) ? at_dram[k] : 0;
    if (lines > most) most = lines;
    if (k < 12) counts = {counts, $sformatf(" %0d", lines)};
    sum += lines;
    check(sum <= k + 1, $sformatf("%s: %0d RD and WR of port 0 by the end of window %0d, cap 1 per window",
                                  what, sum, k));
  end

  $display("%s: first window from cycle %0d, AW in cycle %0d (window %0d), bound %0d cycles after AW, %s",
           what, ctrl_cycle(first), ctrl_cycle(aw - 1), (aw - 1 - first) / CapPhaseWindow,
           bound - aw, (b < 0) ? "no B" : (b < lifted) ? $sformatf(
           "B %0d cycles after AW", b - aw) : $sformatf(
           "no B in %0d cycles after AW, B %0d cycles after the caps were lifted", lifted - aw,
           b - lifted));
  $display("%s: %0d reads done in %0d windows (%0d before the AW), RD and WR of port 0 in the first windows:%s, most in one window %0d, %0d lines at the ports not placed in one window",
           what, reads_done, windows, reads_before, counts, most, unplaced);
  check(reads_before >= 2 && reads_done * 2 >= windows, $sformatf(
        "scenario not reached: %s, %0d reads done in %0d windows, %0d before the write", what,
        reads_done, windows, reads_before));

  // Read back with the caps lifted; the scoreboard judges the bytes
  errors_before = sb.errors;
  back = line_read(0, line, 8'h2);
  back.qos = 4'h0;
  back.lock = 1'b0;
  send(0, back);
  waited = 0;
  while (back.r_seen < back.beats && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(back.r_seen >= back.beats && sb.errors == errors_before, $sformatf(
        "%s: read back of the written line %s", what, (back.r_seen < back.beats) ?
        "did not return in 2000 cycles" : "returned bytes other than those written"));
  drain(20_000);
endtask

task automatic test_arb_cap_phase();
  int unsigned caps[MaxPorts];
  cfg.ref_enable = 1'b0;
  bring_up();
  cap_phase_trial(1'b0, CapPhaseAge, 0);
  cap_phase_trial(1'b1, CapPhaseAge, 1);
  cap_phase_trial(1'b0, 0, 2);
  cap_phase_trial(1'b1, 0, 3);
  foreach (caps[p]) caps[p] = 0;
  program_arbiter(0, 0, caps);
endtask

// Port 0, capped at one line per 64-cycle window with aging off and every QoS 0, keeps eight
// single-line reads open to subchannel 0 and sends one write there, while port 1 sends a read
// to subchannel 0 every 32 cycles. Port 1 wins on subchannel 0 between two lines of port 0, so
// a tie-break that only rotated over ports would put port 0's read ahead of its write every
// time. Only the alternation of a port's read and write heads lets the write in.
//
// Bound on AW to B. The write reaches the head of its FIFO within AgeToHead cycles of its AW
// handshake. With one line left and no turns, port 0 is allowed on subchannel 0 in every cycle
// whose rotation position is 0, and a head that wins there is granted by the first cycle of the
// first window whose rotation starts at subchannel 0, within NumSc windows. The read and write
// heads take the lines there in turn, so the write is granted within 2 x NumSc windows. Port 1's
// read beats port 0's heads only when port 0 won last, and then loses to them, so each of the
// two grants can slip to the next allowed cycle, NumSc cycles on. B follows within AgeGrantToB.
localparam int unsigned OwnHeadsWindow = 64;
localparam int unsigned OwnHeadsOpen = 8;
localparam int unsigned OwnHeadsTrickle = 32;
localparam int unsigned OwnHeadsWriteAt = 200;
localparam int unsigned OwnHeadsWindows = 40;
localparam int unsigned OwnHeadsBound = AgeToHead + 2 * NumSc * OwnHeadsWindow + 2 * NumSc
    + AgeGrantToB;

task automatic own_heads_trial(bit partial, longint unsigned line);
  cmb_axi_burst reads[$];
  cmb_axi_burst lines_of[$];
  cmb_axi_burst open[$];
  cmb_axi_burst trickle[$];
  cmb_axi_burst write_burst;
  cmb_axi_burst back;
  int unsigned caps[MaxPorts];
  int unsigned reads_done;
  int unsigned trickle_done;
  int unsigned windows;
  int unsigned most;
  int unsigned errors_before;
  bit over;
  int from_window[$];
  int to_window[$];
  longint first;
  longint run_end;
  string kind;
  kind = partial ? "4-byte write" : "full-line write";
  foreach (caps[p]) caps[p] = 0;
  caps[0] = 1;
  program_arbiter(0, OwnHeadsWindow, caps);

  // Start once the first window has begun, so every line of port 0 falls in a window
  first = apb.access_cycle + 2;
  while (cycle < first) @(posedge clk);

  write_burst = null;
  for (int c = 0; c < int'(OwnHeadsWriteAt + OwnHeadsWindows * OwnHeadsWindow); c++) begin
    for (int k = open.size() - 1; k >= 0; k--) if (aged_burst_done(open[k])) open.delete(k);
    while (open.size() < OwnHeadsOpen) begin
      open.push_back(aged_load_burst(0, 1'b0));
      reads.push_back(open[$]);
      send(0, open[$]);
    end

    if (c % OwnHeadsTrickle == 0) begin
      trickle.push_back(aged_load_burst(1, 1'b0));
      send(1, trickle[$]);
    end

    if (c == int'(OwnHeadsWriteAt)) begin
      if (partial) begin
        write_burst = master[0].make(1'b1, (line << 6) + 4 * test_rng.range(15), 1, 2, BURST_INCR,
                                     8'h1);
        write_burst.compute();
        master[0].fill_data(write_burst, 0);
      end else write_burst = line_write(0, line, 8'h1);
      write_burst.qos = 4'h0;
      write_burst.lock = 1'b0;
      send(0, write_burst);
    end
    @(posedge clk);
  end
  run_end = cycle;

  // Lift the caps before the drain, so that a write still waiting completes
  caps[0] = 0;
  program_arbiter(0, 0, caps);
  drain(20_000);

  reads_done = 0;
  foreach (reads[i]) if (reads[i].first_r_time >= 0 && reads[i].first_r_time < run_end) reads_done++;
  trickle_done = 0;
  foreach (trickle[i])
  if (trickle[i].first_r_time >= 0 && trickle[i].first_r_time < run_end) trickle_done++;
  $display("arb_cap_own_heads, %s: AW at %0d, B at %0d (%0d cycles after AW, bound %0d), caps on until %0d, port 0 reads done %0d, port 1 reads done %0d",
           kind, write_burst.addr_time, write_burst.b_time,
           write_burst.b_time - write_burst.addr_time, OwnHeadsBound, run_end, reads_done,
           trickle_done);
  if (write_burst.b_time < 0 || write_burst.b_time >= run_end)
    check(1'b0, $sformatf("%s: no B in the %0d cycles after AW at %0d with the caps on, bound %0d",
                          kind, run_end - write_burst.addr_time, write_burst.addr_time,
                          OwnHeadsBound));
  else
    check(write_burst.b_time - write_burst.addr_time <= OwnHeadsBound, $sformatf(
          "%s: AW at %0d, B at %0d (%0d cycles), bound %0d", kind, write_burst.addr_time,
          write_burst.b_time, write_burst.b_time - write_burst.addr_time, OwnHeadsBound));
  check(reads_done * 2 >= OwnHeadsWindows, $sformatf(
        "scenario not reached: %s, %0d port 0 reads done in %0d windows", kind, reads_done,
        OwnHeadsWindows));
  check(trickle_done * 2 * OwnHeadsTrickle >= OwnHeadsWindows * OwnHeadsWindow, $sformatf(
        "scenario not reached: %s, %0d port 1 reads done", kind, trickle_done));

  // Port 0 lines per run of windows. A read is granted after its AR handshake and before its
  // first R, and a write no earlier than AgeGrantToB cycles before its B. A line whose span
  // lies a cycle clear of the edges of windows a to k was granted in them, and with the caps
  // lifted at run_end only the windows that ended before it are judged.
  foreach (reads[i]) lines_of.push_back(reads[i]);
  lines_of.push_back(write_burst);
  foreach (lines_of[i]) begin
    longint low;
    longint done_at;
    done_at = lines_of[i].write ? lines_of[i].b_time : lines_of[i].first_r_time;
    if (done_at < 0 || done_at >= run_end) continue;
    low = lines_of[i].addr_time + 1;
    if (lines_of[i].write && done_at - AgeGrantToB > low) low = done_at - AgeGrantToB;
    if (low - 1 < first) continue;
    from_window.push_back(int'((low - 1 - first) / OwnHeadsWindow));
    to_window.push_back(int'((done_at - first) / OwnHeadsWindow));
  end
  windows = int'((run_end - first) / OwnHeadsWindow);
  most = 0;
  over = 1'b0;
  for (int a = 0; a < int'(windows) && !over; a++)
  for (int k = a; k < int'(windows) && !over; k++) begin
    int lines;
    lines = 0;
    foreach (from_window[i]) if (from_window[i] >= a && to_window[i] <= k) lines++;
    if (a == k && lines > int'(most)) most = lines;
    if (lines > k - a + 1) begin
      check(1'b0, $sformatf("%s: port 0 granted %0d lines in windows %0d to %0d from cycle %0d, cap 1 per window",
                            kind, lines, a, k, first + a * OwnHeadsWindow));
      over = 1'b1;
    end
  end
  $display("arb_cap_own_heads, %s: %0d windows from cycle %0d judged, most port 0 lines in one window %0d",
           kind, windows, first, most);

  // Read back with the caps off; the scoreboard judges the bytes
  errors_before = sb.errors;
  back = line_read(0, line, 8'h2);
  send(0, back);
  drain(20_000);
  check(back.r_seen == back.beats && sb.errors == errors_before, $sformatf(
        "%s: read back of line 0x%0h %s", kind, line, (back.r_seen < back.beats) ?
        "did not complete" : "returned bytes other than those written"));
endtask

task automatic test_arb_cap_own_heads();
  longint unsigned line;
  cfg.ref_enable = 1'b0;
  bring_up();
  line = cfg.line_of(0, 2, 1, 5, test_rng.range(row_lines() - 1));
  own_heads_trial(1'b0, line);
  own_heads_trial(1'b1, line);
endtask

// Same-ID reads split across subchannels, with the arbiter and a reordering scheduler between
// them: bursts of one ID whose lines alternate subchannels, on rows kept busy on one side
task automatic test_same_id_split();
  int reversed;
  reversed = 0;
  cfg.set_reference_refresh();
  bring_up();
  program_page(0, 8);
  for (int p = 0; p < int'(NumPorts); p++) begin
    master[p].addr_lo = 64'h5_0000 << 6;
    master[p].addr_hi = 64'h5_0400 << 6;
    master[p].id_count = 2;
    master[p].pct_long = 20;
  end
  backpressure(10, 70);
  fork
    random_traffic(Edge ? 500 : 900, 25);
    // The reset map puts line L on sc0 and L + 1 on sc1 in the same bank, row and column. The
    // sc1 row is opened first, so the sc0 line is a miss and its data returns second.
    for (int i = 0; i < 120; i++) begin
      int p;
      longint unsigned line;
      p = i % NumPorts;
      line = cfg.line_of(0, i % 8, 1, 17'h700 + i % 5, 2 * (i % 16));
      send(p, line_read(p, line + 1, 8'h8));
      wait_cycles(30);
      send(p, line_read(p, line, 8'h9, 2));
      wait_cycles(30);
      if (mon_rd_time.exists(cfg.line_key(line)) && mon_rd_time.exists(cfg.line_key(line + 1))
          && mon_rd_time[cfg.line_key(line + 1)] < mon_rd_time[cfg.line_key(line)])
        reversed++;
    end
  join
  drain();
  $display("same-ID pairs whose sc1 line was read before the sc0 line: %0d of 120", reversed);
  check(reversed > 0, "scenario not reached: no same-ID pair read in reverse order");
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------

// This file's tests run with a budget of 200,000 cycles
`define CMB_SCHED_TEST(name, run) `CMB_TOP_TEST(name, cycle_budget = 200_000; run)

`CMB_SCHED_TEST("sched_reorder", test_sched_reorder())
`CMB_SCHED_TEST("sched_bg_stream", test_sched_bg_stream())
`CMB_SCHED_TEST("sched_hit_cap", test_sched_hit_cap())
`CMB_SCHED_TEST("sched_merge_stream", test_sched_merge_stream())
`CMB_SCHED_TEST("sched_watermark_share", test_sched_watermark_share())
`CMB_SCHED_TEST("ref_same_bank", test_ref_same_bank())
`CMB_SCHED_TEST("rh_rfm_block", test_rh_rfm_block())
`CMB_SCHED_TEST("rh_rfm_hammer", test_rh_rfm_hammer())
`CMB_SCHED_TEST("rh_rfm_dec_one", test_rh_rfm_dec_one())
`CMB_SCHED_TEST("rh_refsb_decrement", test_rh_refsb_decrement())
`CMB_SCHED_TEST("ref_rh_corner", test_ref_rh_corner())
`CMB_SCHED_TEST("rh_rfm_order", test_rh_rfm_order())
`CMB_SCHED_TEST("rh_rfm_kept_refsb", test_rh_rfm_kept_refsb())
`CMB_SCHED_TEST("rh_rfm_kept_pd", test_rh_rfm_kept_pd())
`CMB_SCHED_TEST("rh_rfm_named_gap", test_rh_rfm_named_gap())
`CMB_SCHED_TEST("ref_act_same_cycle", test_ref_act_same_cycle())
`CMB_SCHED_TEST("arb_qos", test_arb_qos())
`CMB_SCHED_TEST("arb_aging", test_arb_aging())
`CMB_SCHED_TEST("arb_aged_partial", test_arb_aged_partial())
`CMB_SCHED_TEST("arb_aged_partial_cap", test_arb_aged_partial_cap())
`CMB_SCHED_TEST("arb_aged_partial_cap_spread", test_arb_aged_partial_cap_spread())
`CMB_SCHED_TEST("arb_cap", test_arb_cap())
`CMB_SCHED_TEST("arb_cap_phase", test_arb_cap_phase())
`CMB_SCHED_TEST("arb_cap_own_heads", test_arb_cap_own_heads())
`CMB_SCHED_TEST("same_id_split", test_same_id_split())
