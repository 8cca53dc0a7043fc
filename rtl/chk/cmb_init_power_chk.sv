// Assertions of the command list sequencer and the power states
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. The checker takes whole structs
// and looks at a few of their fields.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module cmb_init_power_chk
  import cmb_pkg::*;
#(
    parameter int unsigned NumSc    = 2,
    parameter int unsigned Channels = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             por_n,
    input logic                             regs_init_list_start,
    input logic                             regs_init_list_wr_en,
    input logic                             regs_init_list_rd_en,
    input logic                             init_regs_busy,
    input logic                             init_regs_done,
    input logic                             init_regs_traffic_on,
    input logic                             init_regs_refused,
    input cmb_power_state_e                 init_regs_power,
    input logic                             init_regs_sr_pending,
    input logic                             init_sched_hold,
    input cmb_slot_t        [    NumSc-1:0] init_sched_cmd,
    input logic             [    NumSc-1:0] sched_init_cmd_done,
    input logic                             init_ref_freeze,
    input logic             [    NumSc-1:0] ref_init_due,
    input logic             [    NumSc-1:0] ref_init_sr_ok,
    input logic             [    NumSc-1:0] list_pending_q,
    input logic             [    NumSc-1:0] pwr_pending_q,
    input logic                             start_ok,
    input logic                             sr_entry_go,
    input logic                             in_self_refresh,
    input logic             [ Channels-1:0] dram_reset_n,
    input logic                             list_exec,
    input logic                             dram_reset_high,
    input logic                             list_cmd_go,
    input cmb_list_entry_t                  list_entry,
    input logic                             pwr_cmd_go,
    input logic                             sr_close_go,
    input logic                             pd_enter_go,
    input logic                             pd_entering,
    input logic                             in_power_down,
    input logic                             pd_exit_go,
    input logic                             sr_entering,
    input logic                             sr_exit_go,
    input logic             [PowerTimW-1:0] pd_min_tck,
    input logic             [PowerTimW-1:0] sr_min_tck
);

  logic [NumSc-1:0] cmd_pending;
  assign cmd_pending = list_pending_q | pwr_pending_q;

  a_hold_covers_busy :
  assert property (@(posedge clk) disable iff (!rst_n) init_regs_busy |-> init_sched_hold);
  a_hold_is_list_or_power :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_sched_hold |-> init_regs_busy || (init_regs_power != PWR_ACTIVE));
  a_busy_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_regs_busy && init_regs_done));
  a_start_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_ok |=> init_regs_busy && !init_regs_done);
  a_refused_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_init_list_start && init_regs_refused && !init_regs_busy |=> !init_regs_busy);
  a_traffic_on_in_list :
  assert property (@(posedge clk) disable iff (!rst_n) init_regs_traffic_on |-> init_regs_busy);
  a_apb_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(regs_init_list_wr_en && regs_init_list_rd_en));

  // The list and the power states never share the command path
  a_list_only_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (list_pending_q != '0) |-> (init_regs_power == PWR_ACTIVE) && (pwr_pending_q == '0));
  a_no_request_in_list :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_regs_busy && init_regs_sr_pending));

  // Self-refresh entry only below the debt limit, with the refresh frozen
  a_sre_debt_ok :
  assert property (@(posedge clk) disable iff (!rst_n) sr_entry_go |-> &ref_init_sr_ok);
  a_sr_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) in_self_refresh |-> init_ref_freeze);

  // Power states start on every subchannel at once, and only when every
  // subchannel's refresh allows it
  a_pwr_cmd_everywhere :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_cmd_go |=> (pwr_pending_q == '1));
  a_sr_close_debt_ok :
  assert property (@(posedge clk) disable iff (!rst_n) sr_close_go |-> &ref_init_sr_ok);
  a_pd_enter_no_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) pd_enter_go |-> !(|ref_init_due));

  // Subchannels and channels named by the list entry. Mask bits past NumSc
  // are ignored, and a reset op whose mask names none of our subchannels
  // moves every pin.
  logic [   NumSc-1:0] named_sc;
  logic [Channels-1:0] named_channel;

  assign named_sc = NumSc'({list_entry.sc_mask_high, list_entry.sc_mask_low});

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      named_channel[c] = (named_sc[2*c] || named_sc[2*c+1]) || (named_sc == '0);
    end
  end

  // Only a list op moves a DRAM reset pin, exactly the pins of the channels it
  // names, and a controller reset never does
  logic                dram_reset_op;
  logic [Channels-1:0] reset_named_q;
  logic                reset_high_q;
  logic [Channels-1:0] dram_reset_n_last_q;

  assign dram_reset_op = list_exec &&
      ((list_entry.op == ListOpDramResetLow) || (list_entry.op == ListOpDramResetHigh));

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      reset_named_q       <= '0;
      reset_high_q        <= 1'b0;
      dram_reset_n_last_q <= '0;
    end else begin
      reset_named_q       <= dram_reset_op ? named_channel : '0;
      reset_high_q        <= dram_reset_high;
      dram_reset_n_last_q <= dram_reset_n;
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    a_dram_reset_by_list :
    assert property (@(posedge clk) disable iff (!por_n)
        (dram_reset_n[c] != dram_reset_n_last_q[c]) |-> reset_named_q[c]);
    a_dram_reset_named :
    assert property (@(posedge clk) disable iff (!por_n)
        reset_named_q[c] |-> (dram_reset_n[c] == reset_high_q));
  end

  // Least residency: whole cycles spent in the state before its exit is decided
  logic [5:0] dwell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dwell_q <= '0;
    else if (!in_power_down && !in_self_refresh) dwell_q <= '0;
    else if (dwell_q != '1) dwell_q <= dwell_q + 1'b1;
  end

  // Least times in force for the entry. A PDE or SRE placed in cycle x is on
  // phy_slot in x + 1, so it keeps the value of writes up to cycle x - 2, which
  // the register shows in x - 1. Subchannels that place it apart must each see
  // their own value kept.
  logic [PowerTimW-1:0] pd_min_q;
  logic [PowerTimW-1:0] sr_min_q;
  logic [PowerTimW-1:0] pd_entry_min_q;
  logic [PowerTimW-1:0] sr_entry_min_q;
  logic                 entry_placed;

  assign entry_placed = |sched_init_cmd_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_min_q       <= '0;
      sr_min_q       <= '0;
      pd_entry_min_q <= '0;
      sr_entry_min_q <= '0;
    end else begin
      pd_min_q <= pd_min_tck;
      sr_min_q <= sr_min_tck;
      if (!pd_entering && !in_power_down) pd_entry_min_q <= '0;
      else if (pd_entering && entry_placed && pd_min_q > pd_entry_min_q) pd_entry_min_q <= pd_min_q;
      if (!sr_entering && !in_self_refresh) sr_entry_min_q <= '0;
      else if (sr_entering && entry_placed && sr_min_q > sr_entry_min_q) sr_entry_min_q <= sr_min_q;
    end
  end

  a_pd_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_exit_go |-> ({dwell_q, 3'b000} >= (PowerTimW + 1)'(pd_entry_min_q)));
  a_sr_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_exit_go |-> ({dwell_q, 3'b000} >= (PowerTimW + 1)'(sr_entry_min_q)));

  for (genvar s = 0; s < NumSc; s++) begin : g_sc
    // A list command reaches exactly the subchannels its mask names. The
    // entry stays in place until the next one is loaded.
    a_list_cmd_named :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_cmd_go |=> (init_sched_cmd[s].valid == named_sc[s]));
    a_list_cmd_only_named :
    assert property (@(posedge clk) disable iff (!rst_n)
        (list_pending_q[s] || (init_sched_cmd[s].valid && !pwr_pending_q[s])) |-> named_sc[s]);
    a_list_cmd_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_sched_cmd[s].valid && !pwr_pending_q[s] |->
        (init_sched_cmd[s].cmd == cmb_cmd_e'(list_entry.op)) &&
        (init_sched_cmd[s].rank == list_entry.rank) && (init_sched_cmd[s].bg == list_entry.bg) &&
        (init_sched_cmd[s].ba == list_entry.ba) && (init_sched_cmd[s].addr == list_entry.addr));

    a_cmd_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_sched_cmd[s].valid |-> init_sched_hold);
    a_done_for_cmd :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_init_cmd_done[s] |-> init_sched_cmd[s].valid);
    a_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_sched_cmd[s].valid && !sched_init_cmd_done[s] |=>
        init_sched_cmd[s].valid && $stable(
        init_sched_cmd[s]
    ));
    a_cmd_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_init_cmd_done[s] |=> !cmd_pending[s]);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind cmb_init_power cmb_init_power_chk #(
    .NumSc   (NumSc),
    .Channels(Channels)
) u_init_power_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .por_n               (por_n),
    .regs_init_list_start(regs_init_list_start),
    .regs_init_list_wr_en(regs_init_list_wr_en),
    .regs_init_list_rd_en(regs_init_list_rd_en),
    .init_regs_busy      (init_regs_busy),
    .init_regs_done      (init_regs_done),
    .init_regs_traffic_on(init_regs_traffic_on),
    .init_regs_refused   (init_regs_refused),
    .init_regs_power     (init_regs_power),
    .init_regs_sr_pending(init_regs_sr_pending),
    .init_sched_hold     (init_sched_hold),
    .init_sched_cmd      (init_sched_cmd),
    .sched_init_cmd_done (sched_init_cmd_done),
    .init_ref_freeze     (init_ref_freeze),
    .ref_init_due        (ref_init_due),
    .ref_init_sr_ok      (ref_init_sr_ok),
    .list_pending_q      (list_pending_q),
    .pwr_pending_q       (pwr_pending_q),
    .start_ok            (start_ok),
    .sr_entry_go         (sr_entry_go),
    .in_self_refresh     (pwr_state_q == PwrSelfRefresh),
    .dram_reset_n        (dram_reset_n_q),
    .list_exec           (seq_state_q == SeqExec),
    .dram_reset_high     (entry_q.op == ListOpDramResetHigh),
    .list_cmd_go         ((seq_state_q == SeqExec) && entry_is_cmd),
    .list_entry          (entry_q),
    .pwr_cmd_go          (pwr_cmd_start),
    .sr_close_go         ((pwr_state_q == PwrActive) && (pwr_state_d == PwrSrClose)),
    .pd_enter_go         ((pwr_state_q == PwrActive) && (pwr_state_d == PwrPdEnter)),
    .pd_entering         (pwr_state_q == PwrPdEnter),
    .in_power_down       (pwr_state_q == PwrPowerDown),
    .pd_exit_go          ((pwr_state_q == PwrPowerDown) && (pwr_state_d == PwrPdExit)),
    .sr_entering         (pwr_state_q == PwrSrEnter),
    .sr_exit_go          ((pwr_state_q == PwrSelfRefresh) && (pwr_state_d == PwrSrExit)),
    .pd_min_tck          (cfg.pd_min_tck),
    .sr_min_tck          (cfg.sr_min_tck)
);
