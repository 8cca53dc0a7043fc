// Command list sequencer and power states. Firmware fills a 64-entry list
// through the register window and starts it, and the sequencer then holds the
// schedulers and walks the list, handing each DRAM command to the subchannels
// of its mask. The power state machine uses the same command path to send
// PDE/PDX after the power-down idle time and PREA, SRE and SRX for
// self-refresh, which is entered by its own idle time or a register command.
// Power states cover the whole block, so every subchannel of every channel
// enters and leaves them together.
module cmb_init_power
  import cmb_pkg::*;
#(
    parameter int unsigned NumSc    = 2,
    parameter int unsigned Channels = 1
) (
    input logic     clk,
    input logic     rst_n,
    input logic     por_n,
    input cmb_cfg_t cfg,

    // Command list access and control
    input  logic                regs_init_list_start,
    input  logic                regs_init_list_wr_en,
    input  logic                regs_init_list_rd_en,
    input  logic [ListIdxW-1:0] regs_init_list_idx,
    input  logic                regs_init_list_word,
    input  logic [ApbDataW-1:0] regs_init_list_wdata,
    output logic [ApbDataW-1:0] init_regs_list_rdata,
    output logic                init_regs_busy,
    output logic                init_regs_done,
    output logic                init_regs_traffic_on,

    // Power commands and state
    input  logic             regs_init_sr_enter,
    input  logic             regs_init_sr_exit,
    output logic             init_regs_refused,
    output cmb_power_state_e init_regs_power,
    output logic             init_regs_sr_pending,

    // Work in the ports and the schedulers
    input logic port_init_idle,
    input logic sched_init_idle,

    // Scheduler hold and commands per subchannel
    output logic                  init_sched_hold,
    output cmb_slot_t [NumSc-1:0] init_sched_cmd,
    input  logic      [NumSc-1:0] sched_init_cmd_done,

    // Refresh state per subchannel
    output logic             init_ref_freeze,
    input  logic [NumSc-1:0] ref_init_due,
    input  logic [NumSc-1:0] ref_init_sr_ok,

    output logic init_scrub_pause,
    output logic [Channels-1:0] dram_reset_n
);

  localparam int unsigned LowWordW = ApbDataW;
  localparam int unsigned HighWordW = ListEntryW - ApbDataW;
  localparam logic [4:0] FirstDramOp = 5'd1;
  localparam logic [4:0] LastDramOp = 5'd16;
  localparam int unsigned ExitWaitW = TckW - 2;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqWake,
    SeqFetch,
    SeqLoad,
    SeqExec,
    SeqCmd,
    SeqWait
  } cmb_seq_state_e;

  typedef enum logic [3:0] {
    PwrActive,
    PwrPdEnter,
    PwrPowerDown,
    PwrPdExit,
    PwrSrClose,
    PwrSrEnter,
    PwrSelfRefresh,
    PwrSrExit,
    PwrExitWait
  } cmb_pwr_state_e;

  // ---------------------------------------------------------------------------
  // List storage
  // ---------------------------------------------------------------------------

  // One register-file entry holds both APB words. The register block reads
  // the entry before every word write (in the setup phase of a full write,
  // in the first access cycle of a partial one), so the write merges the
  // other word from the read port. APB accesses take the read port first and
  // the sequencer retries its fetch.
  logic                            apb_list_access;
  logic                            seq_fetch;
  logic           [  ListIdxW-1:0] seq_idx_q;
  logic                            ram_rd_en;
  logic           [  ListIdxW-1:0] ram_rd_addr;
  logic           [ListEntryW-1:0] ram_rd_data;
  logic           [ListEntryW-1:0] ram_wr_data;
  logic                            apb_rd_word_q;
  cmb_seq_state_e                  seq_state_q;

  assign apb_list_access = regs_init_list_wr_en || regs_init_list_rd_en;
  assign seq_fetch = (seq_state_q == SeqFetch) && !apb_list_access;
  assign ram_rd_en = regs_init_list_rd_en || seq_fetch;
  assign ram_rd_addr = regs_init_list_rd_en ? regs_init_list_idx : seq_idx_q;

  assign ram_wr_data = regs_init_list_word ?
      {regs_init_list_wdata[HighWordW-1:0], ram_rd_data[LowWordW-1:0]} :
      {ram_rd_data[ListEntryW-1:LowWordW], regs_init_list_wdata};

  cmb_ram_rf #(
      .Width(ListEntryW),
      .Depth(ListEntries)
  ) u_list (
      .clk    (clk),
      .wr_en  (regs_init_list_wr_en),
      .wr_addr(regs_init_list_idx),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rd_word_q <= 1'b0;
    end else if (regs_init_list_rd_en) begin
      apb_rd_word_q <= regs_init_list_word;
    end
  end

  assign init_regs_list_rdata = apb_rd_word_q ? ApbDataW'(ram_rd_data[ListEntryW-1:LowWordW]) :
      ram_rd_data[LowWordW-1:0];

  // ---------------------------------------------------------------------------
  // Power state and command acceptance
  // ---------------------------------------------------------------------------

  cmb_pwr_state_e                   pwr_state_q;
  cmb_pwr_state_e                   pwr_state_d;
  cmb_power_state_e                 power;
  logic                             busy_q;
  logic             [ Channels-1:0] dram_reset_n_q;
  logic                             dram_in_reset;
  logic                             sr_request_q;
  logic                             sr_command_q;
  logic                             sr_exit_q;
  logic                             exit_from_sr_q;
  logic             [    NumSc-1:0] pwr_pending_q;
  logic             [    NumSc-1:0] pwr_pending_d;
  logic             [ExitWaitW-1:0] exit_wait_q;
  logic             [  SrIdleW-1:0] idle_count_q;

  always_comb begin
    unique case (pwr_state_q)
      PwrActive: power = PWR_ACTIVE;
      PwrPdEnter, PwrPowerDown: power = PWR_POWER_DOWN;
      PwrSrClose, PwrSrEnter, PwrSelfRefresh: power = PWR_SELF_REFRESH;
      default: power = PWR_EXITING;
    endcase
  end

  logic sr_enter_refused;
  logic sr_exit_refused;
  logic start_refused;
  logic sr_enter_ok;
  logic sr_exit_ok;
  logic start_ok;

  // Any DIMM still held in reset keeps the block out of the power states
  assign dram_in_reset = !(&dram_reset_n_q);

  assign sr_enter_refused = busy_q || dram_in_reset || (power == PWR_EXITING) || regs_init_sr_exit;
  assign sr_exit_refused = (!sr_request_q && (power != PWR_SELF_REFRESH)) || regs_init_sr_enter;
  assign start_refused = sr_request_q || (power == PWR_SELF_REFRESH) || (power == PWR_EXITING);

  assign sr_enter_ok = regs_init_sr_enter && !sr_enter_refused;
  assign sr_exit_ok = regs_init_sr_exit && !sr_exit_refused;
  assign start_ok = regs_init_list_start && !busy_q && !start_refused;

  assign init_regs_refused = (regs_init_sr_enter && sr_enter_refused) ||
      (regs_init_sr_exit && sr_exit_refused) ||
      (regs_init_list_start && !busy_q && start_refused);

  // ---------------------------------------------------------------------------
  // Idle count
  // ---------------------------------------------------------------------------

  // Ports see every new request first, so only port work restarts the count.
  // Work left in the schedulers alone, such as a refresh, pauses it.
  logic idle;
  logic count_restart;
  logic count_step;
  logic pd_due;
  logic sr_due;

  assign idle = port_init_idle && sched_init_idle;
  assign count_restart = !port_init_idle || !cfg.traffic_enable || dram_in_reset || busy_q ||
      (pwr_state_q == PwrSrExit);
  assign count_step = idle && (idle_count_q != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (count_restart) begin
      idle_count_q <= '0;
    end else if (count_step) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  assign pd_due = (cfg.pd_idle != '0) && (idle_count_q >= SrIdleW'(cfg.pd_idle));
  assign sr_due = (cfg.sr_idle != '0) && (idle_count_q >= cfg.sr_idle);

  // ---------------------------------------------------------------------------
  // Power state machine
  // ---------------------------------------------------------------------------

  logic                 pwr_cmds_done;
  logic                 sr_entry_go;
  logic                 sr_timer_request;
  logic                 sr_request_drop;
  logic [     TckW-1:0] wait_tck;
  logic [ExitWaitW-1:0] wait_cycles;
  logic                 wait_load;
  logic                 wait_step;
  logic                 dwell_done;

  // Transitions wait for the registered done, which keeps the packer's
  // placement out of the state machine's paths.
  assign pwr_pending_d = pwr_pending_q & ~sched_init_cmd_done;
  assign pwr_cmds_done = (pwr_pending_q == '0);

  // One count serves the least time in power-down (tPD) or self-refresh
  // (tCSSR) before the exit, and tXP after PDX or tXS after SRX. It is loaded
  // in controller cycles, rounded up, when the state is entered.
  always_comb begin
    unique case (pwr_state_q)
      PwrPdEnter: wait_tck = TckW'(cfg.pd_min_tck);
      PwrSrEnter: wait_tck = TckW'(cfg.sr_min_tck);
      PwrSrExit:  wait_tck = cfg.tim.xs;
      default:    wait_tck = TckW'(cfg.tim.xp);
    endcase
  end

  assign wait_cycles = ExitWaitW'((TckW + 1)'(wait_tck) + (TckW + 1)'(7) >> 3);
  assign wait_load = (pwr_state_d != pwr_state_q) && ((pwr_state_d == PwrPowerDown) ||
      (pwr_state_d == PwrSelfRefresh) || (pwr_state_d == PwrExitWait));
  assign wait_step = ((pwr_state_q == PwrPowerDown) || (pwr_state_q == PwrSelfRefresh) ||
      (pwr_state_q == PwrExitWait)) && (exit_wait_q != '0);
  assign dwell_done = (exit_wait_q == '0);

  assign sr_timer_request = sr_due && !sr_request_q && !busy_q && !regs_init_list_start &&
      ((pwr_state_q == PwrActive) || (pwr_state_q == PwrPowerDown));

  // A timer request lapses when work arrives, since that also restarts the count
  assign sr_request_drop = sr_request_q && !sr_command_q && !port_init_idle;

  // The entry is checked again once every bank is closed
  assign sr_entry_go = (pwr_state_q == PwrSrClose) && pwr_cmds_done && sr_request_q &&
      !sr_request_drop && !sr_exit_ok && port_init_idle && (&ref_init_sr_ok);

  always_comb begin
    pwr_state_d = pwr_state_q;
    unique case (pwr_state_q)
      PwrActive: begin
        if (sr_request_q && !sr_request_drop && !sr_exit_ok && idle && (&ref_init_sr_ok)) begin
          pwr_state_d = PwrSrClose;
        end else if (pd_due && idle && !(|ref_init_due) && !sr_request_q && !sr_due &&
                     !sr_enter_ok && cfg.traffic_enable && !busy_q && !regs_init_list_start) begin
          pwr_state_d = PwrPdEnter;
        end
      end
      PwrPdEnter: begin
        if (pwr_cmds_done) pwr_state_d = PwrPowerDown;
      end
      PwrPowerDown: begin
        if (dwell_done &&
            (!idle || (|ref_init_due) || (cfg.pd_idle == '0) || busy_q || sr_request_q)) begin
          pwr_state_d = PwrPdExit;
        end
      end
      PwrPdExit: begin
        if (pwr_cmds_done) pwr_state_d = PwrExitWait;
      end
      PwrSrClose: begin
        if (pwr_cmds_done) pwr_state_d = sr_entry_go ? PwrSrEnter : PwrActive;
      end
      PwrSrEnter: begin
        if (pwr_cmds_done) pwr_state_d = PwrSelfRefresh;
      end
      PwrSelfRefresh: begin
        if (dwell_done && (!idle || sr_exit_q || sr_exit_ok)) pwr_state_d = PwrSrExit;
      end
      PwrSrExit: begin
        if (pwr_cmds_done) pwr_state_d = PwrExitWait;
      end
      PwrExitWait: begin
        if (exit_wait_q <= ExitWaitW'(1)) pwr_state_d = PwrActive;
      end
      default: pwr_state_d = PwrActive;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_state_q <= PwrActive;
    end else begin
      pwr_state_q <= pwr_state_d;
    end
  end

  // Power commands outstanding per subchannel, loaded on entering each
  // command state
  logic pwr_cmd_start;

  assign pwr_cmd_start = (pwr_state_d != pwr_state_q) &&
      ((pwr_state_d == PwrPdEnter) || (pwr_state_d == PwrPdExit) ||
       (pwr_state_d == PwrSrClose) || (pwr_state_d == PwrSrEnter) ||
       (pwr_state_d == PwrSrExit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_pending_q <= '0;
    end else if (pwr_cmd_start) begin
      pwr_pending_q <= '1;
    end else begin
      pwr_pending_q <= pwr_pending_d;
    end
  end

  // Least residency and exit wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_wait_q <= '0;
    end else if (wait_load) begin
      exit_wait_q <= wait_cycles;
    end else if (wait_step) begin
      exit_wait_q <= exit_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_from_sr_q <= 1'b0;
    end else if ((pwr_state_d == PwrExitWait) && (pwr_state_q != PwrExitWait)) begin
      exit_from_sr_q <= (pwr_state_q == PwrSrExit);
    end
  end

  // Self-refresh request, its origin, and an exit asked for during entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_request_q <= 1'b0;
      sr_command_q <= 1'b0;
    end else if (sr_entry_go || sr_exit_ok || sr_request_drop ||
                 ((pwr_state_q == PwrSrClose) && pwr_cmds_done && !sr_command_q)) begin
      sr_request_q <= 1'b0;
      sr_command_q <= 1'b0;
    end else if (sr_enter_ok && (pwr_state_q != PwrSrEnter) &&
                 (pwr_state_q != PwrSelfRefresh)) begin
      sr_request_q <= 1'b1;
      sr_command_q <= 1'b1;
    end else if (sr_timer_request) begin
      sr_request_q <= 1'b1;
    end
  end

  // An exit asked for before tCSSR has passed is kept until it has
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_exit_q <= 1'b0;
    end else if ((pwr_state_q == PwrSelfRefresh) && dwell_done) begin
      sr_exit_q <= 1'b0;
    end else if (sr_exit_ok && ((pwr_state_q == PwrSrEnter) || (pwr_state_q == PwrSelfRefresh))) begin
      sr_exit_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // List sequencer
  // ---------------------------------------------------------------------------

  cmb_seq_state_e                  seq_state_d;
  cmb_list_entry_t                 entry_q;
  cmb_list_entry_t                 ram_entry;
  logic            [    MaxSc-1:0] entry_list_mask;
  logic            [    NumSc-1:0] entry_sc_mask;
  logic            [    NumSc-1:0] list_pending_q;
  logic            [    NumSc-1:0] list_pending_d;
  logic            [ListWaitW-1:0] wait_count_q;
  logic                            done_q;
  logic                            traffic_on_q;
  logic                            entry_is_cmd;
  logic                            list_last;
  logic                            list_finish;

  assign ram_entry       = cmb_list_entry_t'(ram_rd_data);
  assign entry_list_mask = {entry_q.sc_mask_high, entry_q.sc_mask_low};
  assign entry_sc_mask   = entry_list_mask[NumSc-1:0];
  assign entry_is_cmd    = (entry_q.op >= FirstDramOp) && (entry_q.op <= LastDramOp);
  assign list_last       = (seq_idx_q == ListIdxW'(ListEntries - 1));
  assign list_pending_d  = list_pending_q & ~sched_init_cmd_done;

  always_comb begin
    seq_state_d = seq_state_q;
    list_finish = 1'b0;
    unique case (seq_state_q)
      SeqIdle: begin
        if (start_ok) seq_state_d = SeqWake;
      end
      SeqWake: begin
        if (pwr_state_q == PwrActive) seq_state_d = SeqFetch;
      end
      SeqFetch: begin
        if (seq_fetch) seq_state_d = SeqLoad;
      end
      SeqLoad: seq_state_d = SeqExec;
      SeqExec: begin
        if (entry_q.op == ListOpEnd) begin
          list_finish = 1'b1;
          seq_state_d = SeqIdle;
        end else if (entry_is_cmd && (entry_sc_mask != '0)) begin
          seq_state_d = SeqCmd;
        end else begin
          seq_state_d = SeqWait;
        end
      end
      SeqCmd: begin
        if (list_pending_d == '0) seq_state_d = SeqWait;
      end
      SeqWait: begin
        if (wait_count_q == '0) begin
          list_finish = list_last;
          seq_state_d = list_last ? SeqIdle : SeqFetch;
        end
      end
      default: seq_state_d = SeqIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SeqIdle;
    end else begin
      seq_state_q <= seq_state_d;
    end
  end

  // Entry index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_idx_q <= '0;
    end else if (start_ok) begin
      seq_idx_q <= '0;
    end else if ((seq_state_q == SeqWait) && (wait_count_q == '0) && !list_last) begin
      seq_idx_q <= seq_idx_q + 1'b1;
    end
  end

  // Current entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (seq_state_q == SeqLoad) begin
      entry_q <= ram_entry;
    end
  end

  // Wait count, taken from the RAM word with the entry and counted in the wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else if (seq_state_q == SeqLoad) begin
      wait_count_q <= ram_entry.wait_cycles;
    end else if ((seq_state_q == SeqWait) && (wait_count_q != '0)) begin
      wait_count_q <= wait_count_q - 1'b1;
    end
  end

  // List commands outstanding per subchannel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_pending_q <= '0;
    end else if ((seq_state_q == SeqExec) && entry_is_cmd) begin
      list_pending_q <= entry_sc_mask;
    end else if (seq_state_q == SeqCmd) begin
      list_pending_q <= list_pending_d;
    end
  end

  // Busy and sticky done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (start_ok || list_finish) begin
      busy_q <= start_ok;
      done_q <= list_finish;
    end
  end

  // DRAM reset and traffic enable
  // A reset op moves the pin of every channel with a subchannel in its mask.
  // A mask that names no subchannel of this build moves every pin, so a list
  // written for one channel drives both.
  logic [Channels-1:0] dram_reset_channel;
  logic [Channels-1:0] dram_toggle_d;
  logic [Channels-1:0] dram_toggle_q;

  always_comb begin
    logic [NumSc-1:0] load_sc_mask;
    load_sc_mask = NumSc'({ram_entry.sc_mask_high, ram_entry.sc_mask_low});
    for (int c = 0; c < Channels; c++) begin
      dram_reset_channel[c] = (load_sc_mask[2*c+:2] != '0) || (load_sc_mask == '0);
      dram_toggle_d[c] = (seq_state_q == SeqLoad) && dram_reset_channel[c] &&
          (((ram_entry.op == ListOpDramResetLow) && dram_reset_n_q[c]) ||
           ((ram_entry.op == ListOpDramResetHigh) && !dram_reset_n_q[c]));
    end
  end

  // The op is decoded as its entry loads, into a one-bit toggle request per pin
  // that is set through the op's own cycle. The controller reset can only clear
  // that flop, so a reset that reaches the sequencer's flops in any order never
  // decodes a pin move out of other states or ops, and only a reset landing in
  // the op's cycle can leave the pin at its old level.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_toggle_q <= '0;
    end else begin
      dram_toggle_q <= dram_toggle_d;
    end
  end

  // Only the power-on reset clears the pins, because a DIMM that sees a reset
  // loses its mode registers and refresh state
  for (genvar c = 0; c < Channels; c++) begin : g_dram_reset
    always_ff @(posedge clk or negedge por_n) begin
      if (!por_n) begin
        dram_reset_n_q[c] <= 1'b0;
      end else if (dram_toggle_q[c]) begin
        dram_reset_n_q[c] <= !dram_reset_n_q[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_on_q <= 1'b0;
    end else begin
      traffic_on_q <= (seq_state_q == SeqExec) && (entry_q.op == ListOpTrafficOn);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  cmb_cmd_e pwr_cmd;
  logic     pwr_hold;

  always_comb begin
    unique case (pwr_state_q)
      PwrPdEnter: pwr_cmd = CMD_PDE;
      PwrPdExit:  pwr_cmd = CMD_PDX;
      PwrSrClose: pwr_cmd = CMD_PREA;
      PwrSrEnter: pwr_cmd = CMD_SRE;
      PwrSrExit:  pwr_cmd = CMD_SRX;
      default:    pwr_cmd = CMD_NOP;
    endcase
  end

  assign pwr_hold = (pwr_state_q != PwrActive);

  // A command stays valid until its done pulse has been registered, so the
  // scheduler must not pick it again while one pick is still in flight. The
  // list runs only while the power state is active, so the two never share.
  always_comb begin
    for (int s = 0; s < NumSc; s++) begin
      init_sched_cmd[s] = '0;
      if (pwr_pending_q[s]) begin
        init_sched_cmd[s].valid = 1'b1;
        init_sched_cmd[s].cmd   = pwr_cmd;
      end else begin
        init_sched_cmd[s].valid = list_pending_q[s];
        init_sched_cmd[s].cmd   = cmb_cmd_e'(entry_q.op);
        init_sched_cmd[s].rank  = entry_q.rank;
        init_sched_cmd[s].bg    = entry_q.bg;
        init_sched_cmd[s].ba    = entry_q.ba;
        init_sched_cmd[s].addr  = entry_q.addr;
        init_sched_cmd[s].ap    = entry_q.ap;
      end
    end
  end

  // The refresh manager stops its interval on SRE by itself. We keep it
  // stopped after SRX until the hold is released, so the interval cannot
  // expire while tXS still holds every command.
  assign init_ref_freeze = (pwr_state_q == PwrSelfRefresh) || (pwr_state_q == PwrSrExit) ||
      ((pwr_state_q == PwrExitWait) && exit_from_sr_q);

  // Patrol scrub waits out the power states, so it never wakes the DRAM
  assign init_scrub_pause = pwr_hold;

  assign init_sched_hold = busy_q || pwr_hold;
  assign init_regs_busy = busy_q;
  assign init_regs_done = done_q;
  assign init_regs_traffic_on = traffic_on_q;
  assign init_regs_power = power;
  assign init_regs_sr_pending = sr_request_q;
  assign dram_reset_n = dram_reset_n_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    cfg, entry_list_mask, entry_q.wait_cycles, regs_init_list_wdata[ApbDataW-1:HighWordW]
  };

endmodule
