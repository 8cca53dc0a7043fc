// Command list sequencer. Firmware fills a 64-entry list through the
// register window and starts it. The sequencer then holds the schedulers,
// walks the list from entry 0, hands each DRAM command to the subchannels of
// its mask and waits for them, waits the entry's cycle count, and stops at an
// END entry or after entry 63. Other list operations drive the DRAM reset
// and turn traffic on.
module cmb_init_power
  import cmb_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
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

    // Scheduler hold and list commands per subchannel
    output logic                  init_sched_hold,
    output cmb_slot_t [NumSc-1:0] init_sched_cmd,
    input  logic      [NumSc-1:0] sched_init_cmd_done,

    // Refresh state per subchannel, for the power states
    output logic             init_ref_freeze,
    // Read by the power states, which are not built yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NumSc-1:0] ref_init_due,
    input  logic [NumSc-1:0] ref_init_sr_ok,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic dram_reset_n
);

  assign init_ref_freeze = 1'b0;

  localparam int unsigned LowWordW = ApbDataW;
  localparam int unsigned HighWordW = ListEntryW - ApbDataW;
  localparam logic [4:0] FirstDramOp = 5'd1;
  localparam logic [4:0] LastDramOp = 5'd16;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqFetch,
    SeqLoad,
    SeqExec,
    SeqCmd,
    SeqWait
  } cmb_seq_state_e;

  // ---------------------------------------------------------------------------
  // List storage
  // ---------------------------------------------------------------------------

  // The two APB words of an entry live in separate RAMs, so a word write
  // needs no read-modify-write. The sequencer reads both halves together.
  // APB accesses take the RAMs first and the sequencer retries its fetch.
  logic                           apb_list_access;
  logic                           seq_fetch;
  logic           [ ListIdxW-1:0] seq_idx_q;
  logic           [ ListIdxW-1:0] ram_addr;
  logic                           ram_low_en;
  logic                           ram_high_en;
  logic                           ram_low_we;
  logic                           ram_high_we;
  logic           [ LowWordW-1:0] ram_low_rdata;
  logic           [HighWordW-1:0] ram_high_rdata;
  logic                           apb_rd_word_q;
  cmb_seq_state_e                 seq_state_q;

  assign apb_list_access = regs_init_list_wr_en || regs_init_list_rd_en;
  assign seq_fetch       = (seq_state_q == SeqFetch) && !apb_list_access;

  assign ram_addr        = apb_list_access ? regs_init_list_idx : seq_idx_q;
  assign ram_low_we      = regs_init_list_wr_en && !regs_init_list_word;
  assign ram_high_we     = regs_init_list_wr_en && regs_init_list_word;
  assign ram_low_en      = seq_fetch || regs_init_list_rd_en || ram_low_we;
  assign ram_high_en     = seq_fetch || regs_init_list_rd_en || ram_high_we;

  cmb_ram_sp #(
      .Width(LowWordW),
      .Depth(ListEntries)
  ) u_list_low (
      .clk  (clk),
      .en   (ram_low_en),
      .we   (ram_low_we),
      .addr (ram_addr),
      .wdata(regs_init_list_wdata),
      .rdata(ram_low_rdata)
  );

  cmb_ram_sp #(
      .Width(HighWordW),
      .Depth(ListEntries)
  ) u_list_high (
      .clk  (clk),
      .en   (ram_high_en),
      .we   (ram_high_we),
      .addr (ram_addr),
      .wdata(regs_init_list_wdata[HighWordW-1:0]),
      .rdata(ram_high_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rd_word_q <= 1'b0;
    end else if (regs_init_list_rd_en) begin
      apb_rd_word_q <= regs_init_list_word;
    end
  end

  assign init_regs_list_rdata = apb_rd_word_q ? ApbDataW'(ram_high_rdata) : ram_low_rdata;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  cmb_seq_state_e                  seq_state_d;
  cmb_list_entry_t                 entry_q;
  logic            [    NumSc-1:0] cmd_pending_q;
  logic            [    NumSc-1:0] cmd_pending_d;
  logic            [ListWaitW-1:0] wait_count_q;
  logic                            busy_q;
  logic                            done_q;
  logic                            dram_reset_n_q;
  logic                            traffic_on_q;
  logic                            entry_is_cmd;
  logic                            list_last;
  logic                            list_finish;
  logic                            seq_start;

  assign seq_start    = regs_init_list_start && !busy_q;
  assign entry_is_cmd = (entry_q.op >= FirstDramOp) && (entry_q.op <= LastDramOp);
  assign list_last    = (seq_idx_q == ListIdxW'(ListEntries - 1));

  assign cmd_pending_d = cmd_pending_q & ~sched_init_cmd_done;

  always_comb begin
    seq_state_d = seq_state_q;
    list_finish = 1'b0;
    unique case (seq_state_q)
      SeqIdle: begin
        if (seq_start) begin
          seq_state_d = SeqFetch;
        end
      end
      SeqFetch: begin
        if (seq_fetch) begin
          seq_state_d = SeqLoad;
        end
      end
      SeqLoad: seq_state_d = SeqExec;
      SeqExec: begin
        if (entry_q.op == ListOpEnd) begin
          list_finish = 1'b1;
          seq_state_d = SeqIdle;
        end else if (entry_is_cmd && (entry_q.sc_mask != '0)) begin
          seq_state_d = SeqCmd;
        end else begin
          seq_state_d = SeqWait;
        end
      end
      SeqCmd: begin
        if (cmd_pending_d == '0) begin
          seq_state_d = SeqWait;
        end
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
    end else if (seq_start) begin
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
      entry_q <= cmb_list_entry_t'({ram_high_rdata, ram_low_rdata});
    end
  end

  // Wait count, loaded when the entry executes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else if (seq_state_q == SeqExec) begin
      wait_count_q <= entry_q.wait_cycles;
    end else if ((seq_state_q == SeqWait) && (wait_count_q != '0)) begin
      wait_count_q <= wait_count_q - 1'b1;
    end
  end

  // Commands outstanding per subchannel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pending_q <= '0;
    end else if ((seq_state_q == SeqExec) && entry_is_cmd) begin
      cmd_pending_q <= entry_q.sc_mask;
    end else if (seq_state_q == SeqCmd) begin
      cmd_pending_q <= cmd_pending_d;
    end
  end

  // Busy and sticky done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (seq_start || list_finish) begin
      busy_q <= seq_start;
      done_q <= list_finish;
    end
  end

  // DRAM reset and traffic enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_reset_n_q <= 1'b0;
    end else if ((seq_state_q == SeqExec) &&
                 ((entry_q.op == ListOpDramResetLow) || (entry_q.op == ListOpDramResetHigh))) begin
      dram_reset_n_q <= (entry_q.op == ListOpDramResetHigh);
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

  // A command stays valid until its done pulse has been registered, so the
  // scheduler must not pick it again while one pick is still in flight.
  always_comb begin
    for (int s = 0; s < NumSc; s++) begin
      init_sched_cmd[s].valid = cmd_pending_q[s];
      init_sched_cmd[s].cmd   = cmb_cmd_e'(entry_q.op);
      init_sched_cmd[s].rank  = entry_q.rank;
      init_sched_cmd[s].bg    = entry_q.bg;
      init_sched_cmd[s].ba    = entry_q.ba;
      init_sched_cmd[s].addr  = entry_q.addr;
      init_sched_cmd[s].ap    = entry_q.ap;
    end
  end

  assign init_sched_hold      = busy_q;
  assign init_regs_busy       = busy_q;
  assign init_regs_done       = done_q;
  assign init_regs_traffic_on = traffic_on_q;
  assign dram_reset_n         = dram_reset_n_q;

  // Power states are not built yet
  logic unused_inputs;
  assign unused_inputs = ^{cfg, entry_q.reserved, regs_init_list_wdata[ApbDataW-1:HighWordW]};

endmodule
