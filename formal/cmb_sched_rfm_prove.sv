// Formal harness of the RFM service bound: scheduler, timing engine and packer
module cmb_sched_rfm_prove
  import cmb_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input logic clk,

    input logic                ins_valid,
    input logic                ins_write,
    input logic                ins_bg,
    input logic                ins_ba,
    input logic                ins_row,
    input logic                ins_col,
    input logic                cycle_parity,
    input logic                tag_full,
    input logic [NumBanks-1:0] act_block,
    input logic                ref_same_bank_in,
    input logic                rfm_same_bank_in,
    input logic                page_close_in,
    input logic                want_raise,
    input logic [     BaW-1:0] want_ba_in,
    input logic                want_held_in,
    input logic                want_switch_in,
    input logic                ref_raise,
    input logic                urgent_raise,
    input logic [     BaW-1:0] ref_ba_in
);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Modes chosen at reset and held
  logic ref_same_bank_q;
  logic rfm_same_bank_q;
  logic page_close_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_same_bank_q <= ref_same_bank_in;
      rfm_same_bank_q <= rfm_same_bank_in;
      page_close_q    <= page_close_in;
    end
  end

  // Small timing set, every value different, as in the timing proof
  cmb_cfg_t cfg;

  always_comb begin
    cfg             = '0;
    cfg.tim.rcd     = TckW'(10);
    cfg.tim.rp      = TckW'(9);
    cfg.tim.ras     = TckW'(20);
    cfg.tim.rc      = TckW'(29);
    cfg.tim.rrd_s   = TckW'(4);
    cfg.tim.rrd_l   = TckW'(6);
    cfg.tim.ccd_s   = TckW'(8);
    cfg.tim.ccd_l   = TckW'(11);
    cfg.tim.wtr_s   = TckW'(2);
    cfg.tim.wtr_l   = TckW'(5);
    cfg.tim.faw     = TckW'(36);
    cfg.tim.rtp     = TckW'(7);
    cfg.tim.wr      = TckW'(12);
    cfg.tim.rtw     = TckW'(14);
    cfg.tim.cwl     = TckW'(6);
    cfg.tim.rfc_ab  = TckW'(21);
    cfg.tim.rfc_sb  = TckW'(15);
    cfg.tim.xs      = TckW'(17);
    cfg.tim.xp      = TckW'(3);
    cfg.tim.refsbrd = TimRefSbRdW'(13);
    for (int c = 0; c < NumCmdCodes; c++) cfg.occ[c] = OccW'(1);
    cfg.wr_dly           = DelayW'(3);
    cfg.wq_high          = (QueueIdxW + 1)'(2);
    cfg.wq_low           = (QueueIdxW + 1)'(1);
    cfg.starve_cap       = CapW'(2);
    cfg.hit_cap          = CapW'(1);
    cfg.page_close       = page_close_q;
    cfg.ref_same_bank    = ref_same_bank_q;
    cfg.rh_rfm_same_bank = rfm_same_bank_q;
    cfg.traffic_enable   = 1'b1;
  end

  // Requests to two banks of index 0 and two of index 1, in two groups
  cmb_line_req_t ins_req;
  cmb_line_req_t ins_req_q;
  logic          ins_valid_q;

  always_comb begin
    ins_req       = '0;
    ins_req.write = ins_write;
    ins_req.bg    = BgW'(ins_bg);
    ins_req.ba    = BaW'(ins_ba);
    ins_req.row   = RowW'(ins_row);
    ins_req.col   = ColLineW'(ins_col);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ins_valid_q <= 1'b0;
      ins_req_q   <= '0;
    end else begin
      ins_valid_q <= ins_valid;
      ins_req_q   <= ins_req;
    end
  end

  // Refresh manager contract. A wanted RFM keeps its index until a refresh or
  // RFM is placed, and an urgent refresh that covers one of its banks may hold
  // it back. In RFMSB mode with same-bank refresh the manager may then name
  // another index that wants an RFM, which it does in the cycle the refresh
  // turns urgent. A refresh request only rises until one is placed. The first
  // cycle after a placement is always free of requests, as the decrement walk
  // makes it.
  cmb_issue_t   [NumPicks-1:0] issue;
  logic                        maint_placed;
  logic                        want_q;
  logic         [     BaW-1:0] want_ba_q;
  logic                        want_held_q;
  logic                        ref_pending_q;
  logic                        ref_urgent_q;
  logic         [     BaW-1:0] ref_ba_q;
  logic                        walk_q;
  logic                        urgent_seen_q;
  cmb_ref_req_t                ref_req;

  assign maint_placed = issue[PICK_MAINT].valid &&
      issue[PICK_MAINT].cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB};

  always_ff @(posedge clk) begin
    if (!rst_n || maint_placed) begin
      want_q        <= 1'b0;
      want_ba_q     <= '0;
      want_held_q   <= 1'b0;
      ref_pending_q <= 1'b0;
      ref_urgent_q  <= 1'b0;
      ref_ba_q      <= '0;
      walk_q        <= 1'b1;
      urgent_seen_q <= 1'b0;
    end else begin
      walk_q <= 1'b0;
      if (!walk_q && !want_q && want_raise) begin
        want_q    <= 1'b1;
        want_ba_q <= want_ba_in;
      end
      if (!walk_q && !ref_pending_q && (ref_raise || urgent_raise)) begin
        ref_pending_q <= 1'b1;
        ref_ba_q      <= ref_ba_in;
      end
      if (!walk_q && urgent_raise) ref_urgent_q <= 1'b1;
      if (!walk_q && want_held_in && (ref_urgent_q || urgent_raise)) begin
        if (want_q && want_switch_in && urgent_raise && !ref_urgent_q && rfm_same_bank_q &&
            ref_same_bank_q)
          want_ba_q <= {want_ba_q[BaW-1:1], !want_ba_q[0]};
        else want_held_q <= 1'b1;
      end
      if (!walk_q && want_q && (ref_urgent_q || urgent_raise)) urgent_seen_q <= 1'b1;
    end
  end

  always_comb begin
    ref_req               = '0;
    ref_req.pending       = ref_pending_q;
    ref_req.urgent        = ref_urgent_q;
    ref_req.same_bank     = ref_same_bank_q;
    ref_req.ba            = ref_same_bank_q ? ref_ba_q : '0;
    ref_req.rfm_pending   = want_q && !want_held_q;
    ref_req.rfm_same_bank = rfm_same_bank_q;
    ref_req.rfm_ba        = rfm_same_bank_q ? want_ba_q : '0;
    ref_req.act_block     = act_block;
  end

  // Scheduler, timing engine and packer as the subchannel connects them
  cmb_slot_t       [NumPicks-1:0]                    pick;
  logic            [NumPicks-1:0][SlotsPerCycle-1:0] legal;
  cmb_slot_vec_t                                     phy_slot;
  cmb_bank_ready_t                                   ready;
  logic            [    RowW-1:0]                    timing_ins_row;
  logic                                              quiet;
  logic            [ QueueIdxW:0]                    rd_free;
  logic            [ QueueIdxW:0]                    wr_free;
  logic                                              init_done;
  cmb_rd_tag_t                                       rd_tag;
  cmb_wr_issue_t                                     wr_issue;
  logic                                              idle;

  cmb_sched #(
      .NumPorts  (4),
      .QueueDepth(Depth),
      .ScIndex   (0)
  ) u_sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .cycle_parity            (cycle_parity),
      .arb_sched_ins_req_s2    (ins_req_q),
      .arb_sched_ins_valid_s2  (ins_valid_q),
      .sched_arb_rd_free       (rd_free),
      .sched_arb_wr_free       (wr_free),
      .timing_sched_ready      (ready),
      .timing_sched_ins_row    (timing_ins_row),
      .ref_sched_req           (ref_req),
      .init_sched_hold         (1'b0),
      .init_sched_cmd          ('0),
      .sched_init_cmd_done     (init_done),
      .sched_pack_pick_s3      (pick),
      .pack_issue_s3           (issue),
      .sched_dp_rd_tag         (rd_tag),
      .sched_dp_wr_issue       (wr_issue),
      .dp_sched_tag_full       (tag_full),
      .dp_sched_mbuf_ready     ('0),
      .dp_sched_mbuf_release   ('0),
      .dp_sched_scrub_drop     (1'b0),
      .dp_sched_scrub_drop_mbuf(1'b0),
      .sched_idle              (idle)
  );

  cmb_bank_timing u_timing (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .pack_issue_s3          (issue),
      .timing_sched_ready     (ready),
      .arb_timing_ins_bank_s1 ({ins_req.bg, ins_req.ba}),
      .arb_timing_ins_valid_s1(ins_valid),
      .timing_sched_ins_row   (timing_ins_row),
      .sched_timing_pick_s3   (pick),
      .timing_pack_legal_s3   (legal),
      .timing_regs_quiet      (quiet)
  );

  cmb_slot_packer u_packer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .sched_pack_pick_s3  (pick),
      .timing_pack_legal_s3(legal),
      .pack_issue_s3       (issue),
      .phy_slot_q          (phy_slot)
  );

  // Arbiter contract: a grant needs room in its queues
  always_comb begin
    if (rst_n && ins_valid_q) begin
      if (ins_req_q.write)
        assume (u_sched.wq_count < (QueueIdxW + 1)'(Depth));
        else assume (u_sched.rq_count < (QueueIdxW + 1)'(Depth));
    end
  end

  // Bound
  // The wait counts from the cycle the RFM is wanted, which is the request
  // cycle R, or from the cycle after a refresh turns urgent, and a command
  // placed here is on the slots a cycle later. N is the number of covered
  // banks that can be open, two of one index for an RFMSB alone and all four
  // otherwise, which makes the bound tighter than the one for 32 banks.
  localparam int unsigned WaitW = 8;

  typedef logic [WaitW-1:0] wait_t;

  function automatic wait_t tck_cycles(int unsigned tck);
    return wait_t'((tck + 7) / 8);
  endfunction

  wait_t rfm_limit;
  wait_t gap_limit;
  wait_t wait_q;
  wait_t since_maint_q;
  logic  urgent_prev_q;
  logic  last_all_q;
  logic  last_ba_q;
  logic  covers_last;

  assign rfm_limit = tck_cycles(
      6 + 8 + 12
  ) + tck_cycles(
      9
  ) + ((rfm_same_bank_q && !urgent_seen_q) ? wait_t'(2) : wait_t'(4)) + wait_t'(8);
  assign covers_last = !rfm_same_bank_q || last_all_q || (BaW'(last_ba_q) == want_ba_q);
  assign gap_limit = (last_all_q ? tck_cycles(
      21
  ) : covers_last ? tck_cycles(
      15
  ) : tck_cycles(
      13
  )) + wait_t'(4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q        <= '0;
      since_maint_q <= '1;
      urgent_prev_q <= 1'b0;
      last_all_q    <= 1'b0;
      last_ba_q     <= 1'b0;
    end else begin
      urgent_prev_q <= ref_urgent_q;
      if (!want_q || maint_placed || (ref_urgent_q && !urgent_prev_q)) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + wait_t'(1);
      if (maint_placed) begin
        since_maint_q <= wait_t'(1);
        last_all_q    <= issue[PICK_MAINT].cmd inside {CMD_REFAB, CMD_RFMAB};
        last_ba_q     <= issue[PICK_MAINT].ba[0];
      end else if (since_maint_q != '1) begin
        since_maint_q <= since_maint_q + wait_t'(1);
      end
    end
  end

  // Requests stay in banks 0, 1, 4 and 5, which hold indices 0 and 1
  always_comb begin
    assume (want_ba_in[BaW-1:1] == '0);
    assume (ref_ba_in[BaW-1:1] == '0);
    if (want_held_in && rfm_same_bank_q && ref_same_bank_q) begin
      assume ((ref_pending_q ? ref_ba_q : ref_ba_in) == (want_q ? want_ba_q : want_ba_in));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_rfm_wait : assert (!(want_q && wait_q >= rfm_limit && since_maint_q > gap_limit));
    end
  end

endmodule
