// Sequential miter of mutant m39: the original power sequencer and the mutant side by side
module cmb_m39_miter
  import cmb_pkg::*;
#(
    parameter int unsigned NumSc    = 2,
    parameter int unsigned Channels = 1
) (
    input logic clk,
    input logic rst_in,
    input logic por_in,

    input cmb_cfg_t                cfg,
    input logic                    regs_init_list_start,
    input logic                    regs_init_list_wr_en,
    input logic                    regs_init_list_rd_en,
    input logic     [ListIdxW-1:0] regs_init_list_idx,
    input logic                    regs_init_list_word,
    input logic     [ApbDataW-1:0] regs_init_list_wdata,
    input logic                    regs_init_sr_enter,
    input logic                    regs_init_sr_exit,
    input logic                    port_init_idle,
    input logic                    sched_init_idle,
    input logic     [   NumSc-1:0] sched_init_cmd_done,
    input logic     [   NumSc-1:0] ref_init_due,
    input logic     [   NumSc-1:0] ref_init_sr_ok,

    // Read word of the command list, shared by both copies
    input logic [ListEntryW-1:0] list_rd_data
);

  // Both resets in the first cycle, and free afterwards
  logic first_q = 1'b1;
  logic rst_n;
  logic por_n;

  always_ff @(posedge clk) first_q <= 1'b0;

  assign rst_n = rst_in && !first_q;
  assign por_n = por_in && !first_q;

  typedef struct packed {
    logic [ApbDataW-1:0]   list_rdata;
    logic                  busy;
    logic                  done;
    logic                  traffic_on;
    logic                  refused;
    cmb_power_state_e      power;
    logic                  sr_pending;
    logic                  sched_hold;
    cmb_slot_t [NumSc-1:0] sched_cmd;
    logic                  ref_freeze;
    logic                  scrub_pause;
    logic [Channels-1:0]   dram_reset_n;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  cmb_init_power #(
      .NumSc   (NumSc),
      .Channels(Channels)
  ) u_gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .por_n               (por_n),
      .cfg                 (cfg),
      .regs_init_list_start(regs_init_list_start),
      .regs_init_list_wr_en(regs_init_list_wr_en),
      .regs_init_list_rd_en(regs_init_list_rd_en),
      .regs_init_list_idx  (regs_init_list_idx),
      .regs_init_list_word (regs_init_list_word),
      .regs_init_list_wdata(regs_init_list_wdata),
      .init_regs_list_rdata(gold.list_rdata),
      .init_regs_busy      (gold.busy),
      .init_regs_done      (gold.done),
      .init_regs_traffic_on(gold.traffic_on),
      .regs_init_sr_enter  (regs_init_sr_enter),
      .regs_init_sr_exit   (regs_init_sr_exit),
      .init_regs_refused   (gold.refused),
      .init_regs_power     (gold.power),
      .init_regs_sr_pending(gold.sr_pending),
      .port_init_idle      (port_init_idle),
      .sched_init_idle     (sched_init_idle),
      .init_sched_hold     (gold.sched_hold),
      .init_sched_cmd      (gold.sched_cmd),
      .sched_init_cmd_done (sched_init_cmd_done),
      .init_ref_freeze     (gold.ref_freeze),
      .ref_init_due        (ref_init_due),
      .ref_init_sr_ok      (ref_init_sr_ok),
      .init_scrub_pause    (gold.scrub_pause),
      .dram_reset_n        (gold.dram_reset_n)
  );

  cmb_init_power_gate #(
      .NumSc   (NumSc),
      .Channels(Channels)
  ) u_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .por_n               (por_n),
      .cfg                 (cfg),
      .regs_init_list_start(regs_init_list_start),
      .regs_init_list_wr_en(regs_init_list_wr_en),
      .regs_init_list_rd_en(regs_init_list_rd_en),
      .regs_init_list_idx  (regs_init_list_idx),
      .regs_init_list_word (regs_init_list_word),
      .regs_init_list_wdata(regs_init_list_wdata),
      .init_regs_list_rdata(gate.list_rdata),
      .init_regs_busy      (gate.busy),
      .init_regs_done      (gate.done),
      .init_regs_traffic_on(gate.traffic_on),
      .regs_init_sr_enter  (regs_init_sr_enter),
      .regs_init_sr_exit   (regs_init_sr_exit),
      .init_regs_refused   (gate.refused),
      .init_regs_power     (gate.power),
      .init_regs_sr_pending(gate.sr_pending),
      .port_init_idle      (port_init_idle),
      .sched_init_idle     (sched_init_idle),
      .init_sched_hold     (gate.sched_hold),
      .init_sched_cmd      (gate.sched_cmd),
      .sched_init_cmd_done (sched_init_cmd_done),
      .init_ref_freeze     (gate.ref_freeze),
      .ref_init_due        (ref_init_due),
      .ref_init_sr_ok      (ref_init_sr_ok),
      .init_scrub_pause    (gate.scrub_pause),
      .dram_reset_n        (gate.dram_reset_n)
  );

  // The wait count may differ only before the sequencer has loaded an entry,
  // in the first four states (idle, wake, fetch and load)
  logic wait_may_differ;

  assign wait_may_differ = (3'(u_gold.seq_state_q) <= 3'd3);

  always_comb begin
    if (!first_q) begin
      a_outputs_equal : assert (gold == gate);

      // Induction helpers: every other register is the same in both copies
      a_seq_state : assert (u_gold.seq_state_q == u_gate.seq_state_q);
      a_seq_idx : assert (u_gold.seq_idx_q == u_gate.seq_idx_q);
      a_entry : assert (u_gold.entry_q == u_gate.entry_q);
      a_wait_count : assert (wait_may_differ || u_gold.wait_count_q == u_gate.wait_count_q);
      a_list_pending : assert (u_gold.list_pending_q == u_gate.list_pending_q);
      a_done : assert (u_gold.done_q == u_gate.done_q);
      a_traffic_on : assert (u_gold.traffic_on_q == u_gate.traffic_on_q);
      a_busy : assert (u_gold.busy_q == u_gate.busy_q);
      a_apb_rd_word : assert (u_gold.apb_rd_word_q == u_gate.apb_rd_word_q);
      a_dram_reset_n : assert (u_gold.dram_reset_n_q == u_gate.dram_reset_n_q);
      a_pwr_state : assert (u_gold.pwr_state_q == u_gate.pwr_state_q);
      a_pwr_pending : assert (u_gold.pwr_pending_q == u_gate.pwr_pending_q);
      a_exit_wait : assert (u_gold.exit_wait_q == u_gate.exit_wait_q);
      a_exit_from_sr : assert (u_gold.exit_from_sr_q == u_gate.exit_from_sr_q);
      a_idle_count : assert (u_gold.idle_count_q == u_gate.idle_count_q);
      a_sr_command : assert (u_gold.sr_command_q == u_gate.sr_command_q);
      a_sr_exit : assert (u_gold.sr_exit_q == u_gate.sr_exit_q);
      a_sr_request : assert (u_gold.sr_request_q == u_gate.sr_request_q);
    end
  end

endmodule

// The list register file of both copies reads one free word, which covers
// every content the list can hold. It is sound because the copies' states,
// and with them their list accesses, are proved equal.
(* keep *)
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  assign rdata_out = 64'(cmb_m39_miter.list_rd_data);

endmodule
