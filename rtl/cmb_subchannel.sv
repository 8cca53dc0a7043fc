// One DDR5 subchannel: arbiter, queues and scheduler, timing engine, packer,
// refresh manager and data path. It sees the ports only through their line
// request FIFOs, write buffer fetch and return banks.
module cmb_subchannel
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts   = 4,
    parameter int unsigned QueueDepth = 32,
    parameter bit          Edge       = 1'b0,
    parameter int unsigned ScIndex    = 0
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,
    input logic     cycle_parity,

    // Port request FIFOs
    input  cmb_port_req_t [NumPorts-1:0] port_arb_rd_req,
    input  logic          [NumPorts-1:0] port_arb_rd_valid,
    output logic          [NumPorts-1:0] arb_port_rd_ready,
    input  cmb_port_req_t [NumPorts-1:0] port_arb_wr_req,
    input  logic          [NumPorts-1:0] port_arb_wr_valid,
    output logic          [NumPorts-1:0] arb_port_wr_ready,
    input  logic          [NumPorts-1:0] cap_arb_capped,
    output logic          [NumPorts-1:0] arb_cap_turn,

    // Patrol scrub
    input  cmb_port_req_t scrub_arb_req,
    input  logic          scrub_arb_valid,
    output logic          arb_scrub_ready,

    // Port write buffers and return banks
    output cmb_fetch_req_t  [NumPorts-1:0] dp_port_fetch_req,
    input  cmb_fetch_data_t [NumPorts-1:0] port_dp_fetch_data,
    output cmb_ret_t                       dp_port_ret,

    // Command list
    input  logic      init_sched_hold,
    input  logic      init_ref_freeze,
    input  logic      init_ref_dram_reset_n,
    output logic      ref_init_due,
    output logic      ref_init_sr_ok,
    input  cmb_slot_t init_sched_cmd,
    output logic      sched_init_cmd_done,

    // PHY
    output cmb_slot_vec_t                phy_slot,
    output logic          [PhyDataW-1:0] phy_wrdata,
    output logic                         phy_wrdata_valid,
    input  logic          [PhyDataW-1:0] phy_rddata,
    input  logic                         phy_rddata_valid,

    // Status
    output cmb_err_event_t                dp_regs_err,
    output logic           [RefDebtW-1:0] ref_regs_debt,
    output logic                          sched_idle,
    output logic                          sc_regs_timing_quiet
);

  // Arbiter to queue
  cmb_line_req_t                                      arb_sched_ins_req_s2;
  logic                                               arb_sched_ins_valid_s2;
  logic            [  QueueIdxW:0]                    sched_arb_rd_free;
  logic            [  QueueIdxW:0]                    sched_arb_wr_free;
  logic            [      BankW-1:0]                  arb_timing_ins_bank_s1;
  logic                                               arb_timing_ins_valid_s1;

  // Scheduler, timing and packer
  cmb_bank_ready_t                                    timing_sched_ready;
  logic            [       RowW-1:0]                  timing_sched_ins_row;
  cmb_ref_req_t                                       ref_sched_req;
  cmb_slot_t       [ NumPicks-1:0]                    sched_pack_pick_s3;
  logic            [ NumPicks-1:0][SlotsPerCycle-1:0] timing_pack_legal_s3;
  cmb_issue_t      [ NumPicks-1:0]                    pack_issue_s3;

  // Scheduler to data path
  cmb_rd_tag_t                                        sched_dp_rd_tag;
  cmb_wr_issue_t                                      sched_dp_wr_issue;
  logic                                               dp_sched_tag_full;
  logic            [MergeBufs-1:0]                    dp_sched_mbuf_ready;
  logic            [MergeBufs-1:0]                    dp_sched_mbuf_release;
  logic                                               dp_sched_scrub_drop;
  logic            [MergeBufW-1:0]                    dp_sched_scrub_drop_mbuf;

  cmb_port_arb #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth)
  ) u_port_arb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .port_arb_rd_req       (port_arb_rd_req),
      .port_arb_rd_valid     (port_arb_rd_valid),
      .arb_port_rd_ready     (arb_port_rd_ready),
      .port_arb_wr_req       (port_arb_wr_req),
      .port_arb_wr_valid     (port_arb_wr_valid),
      .arb_port_wr_ready     (arb_port_wr_ready),
      .cap_arb_capped        (cap_arb_capped),
      .arb_cap_turn          (arb_cap_turn),
      .dp_arb_scrub_req      (scrub_arb_req),
      .dp_arb_scrub_valid    (scrub_arb_valid),
      .arb_dp_scrub_ready    (arb_scrub_ready),
      .sched_arb_rd_free     (sched_arb_rd_free),
      .sched_arb_wr_free     (sched_arb_wr_free),
      .arb_sched_ins_req_s2  (arb_sched_ins_req_s2),
      .arb_sched_ins_valid_s2(arb_sched_ins_valid_s2),
      .arb_timing_ins_bank_s1 (arb_timing_ins_bank_s1),
      .arb_timing_ins_valid_s1(arb_timing_ins_valid_s1)
  );

  cmb_sched #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth),
      .ScIndex   (ScIndex)
  ) u_sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .cycle_parity            (cycle_parity),
      .arb_sched_ins_req_s2    (arb_sched_ins_req_s2),
      .arb_sched_ins_valid_s2  (arb_sched_ins_valid_s2),
      .sched_arb_rd_free       (sched_arb_rd_free),
      .sched_arb_wr_free       (sched_arb_wr_free),
      .timing_sched_ready      (timing_sched_ready),
      .timing_sched_ins_row    (timing_sched_ins_row),
      .ref_sched_req           (ref_sched_req),
      .init_sched_hold         (init_sched_hold),
      .init_sched_cmd          (init_sched_cmd),
      .sched_init_cmd_done     (sched_init_cmd_done),
      .sched_pack_pick_s3      (sched_pack_pick_s3),
      .pack_issue_s3           (pack_issue_s3),
      .sched_dp_rd_tag         (sched_dp_rd_tag),
      .sched_dp_wr_issue       (sched_dp_wr_issue),
      .dp_sched_tag_full       (dp_sched_tag_full),
      .dp_sched_mbuf_ready     (dp_sched_mbuf_ready),
      .dp_sched_mbuf_release   (dp_sched_mbuf_release),
      .dp_sched_scrub_drop     (dp_sched_scrub_drop),
      .dp_sched_scrub_drop_mbuf(dp_sched_scrub_drop_mbuf),
      .sched_idle              (sched_idle)
  );

  cmb_bank_timing u_bank_timing (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .pack_issue_s3        (pack_issue_s3),
      .timing_sched_ready   (timing_sched_ready),
      .arb_timing_ins_bank_s1 (arb_timing_ins_bank_s1),
      .arb_timing_ins_valid_s1(arb_timing_ins_valid_s1),
      .timing_sched_ins_row (timing_sched_ins_row),
      .sched_timing_pick_s3 (sched_pack_pick_s3),
      .timing_pack_legal_s3 (timing_pack_legal_s3),
      .timing_regs_quiet    (sc_regs_timing_quiet)
  );

  cmb_slot_packer u_slot_packer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .sched_pack_pick_s3  (sched_pack_pick_s3),
      .timing_pack_legal_s3(timing_pack_legal_s3),
      .pack_issue_s3       (pack_issue_s3),
      .phy_slot_q          (phy_slot)
  );

  cmb_refresh_rh u_refresh_rh (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .init_ref_hold        (init_sched_hold),
      .init_ref_freeze      (init_ref_freeze),
      .init_ref_dram_reset_n(init_ref_dram_reset_n),
      .ref_init_due         (ref_init_due),
      .ref_init_sr_ok       (ref_init_sr_ok),
      .pack_issue_s3        (pack_issue_s3),
      .ref_sched_req        (ref_sched_req),
      .ref_regs_debt        (ref_regs_debt)
  );

  cmb_datapath #(
      .NumPorts(NumPorts),
      .Edge    (Edge),
      .ScIndex (ScIndex)
  ) u_datapath (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .sched_dp_rd_tag         (sched_dp_rd_tag),
      .sched_dp_wr_issue       (sched_dp_wr_issue),
      .dp_sched_tag_full       (dp_sched_tag_full),
      .dp_sched_mbuf_ready     (dp_sched_mbuf_ready),
      .dp_sched_mbuf_release   (dp_sched_mbuf_release),
      .dp_sched_scrub_drop     (dp_sched_scrub_drop),
      .dp_sched_scrub_drop_mbuf(dp_sched_scrub_drop_mbuf),
      .dp_port_fetch_req       (dp_port_fetch_req),
      .port_dp_fetch_data      (port_dp_fetch_data),
      .dp_port_ret             (dp_port_ret),
      .phy_wrdata              (phy_wrdata),
      .phy_wrdata_valid        (phy_wrdata_valid),
      .phy_rddata              (phy_rddata),
      .phy_rddata_valid        (phy_rddata_valid),
      .dp_regs_err             (dp_regs_err)
  );

endmodule
