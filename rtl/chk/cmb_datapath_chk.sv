// Assertions of the subchannel data path
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. The checker takes whole structs
// and looks at a few of their fields.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module cmb_datapath_chk
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned ScIndex  = 0
) (
    input logic                            clk,
    input logic                            rst_n,
    input cmb_cfg_t                        cfg,
    input cmb_rd_tag_t                     sched_dp_rd_tag,
    input cmb_wr_issue_t                   sched_dp_wr_issue,
    input logic                            dp_sched_tag_full,
    input logic            [MergeBufs-1:0] dp_sched_mbuf_ready,
    input logic            [MergeBufs-1:0] dp_sched_mbuf_release,
    input cmb_fetch_req_t  [ NumPorts-1:0] dp_port_fetch_req,
    input cmb_ret_t                        dp_port_ret,
    input logic                            phy_wrdata_valid,
    input logic                            phy_rddata_valid,
    input cmb_err_event_t                  dp_regs_err,
    input logic                            dp_sched_scrub_drop,
    input logic            [MergeBufW-1:0] dp_sched_scrub_drop_mbuf,
    input logic            [          5:0] tag_count_q,
    input logic            [          4:0] tag_wr_ptr_q,
    input logic            [          4:0] tag_rd_ptr_q,
    input logic            [MergeBufs-1:0] mbuf_fill,
    input cmb_ecc_status_e [MergeBufs-1:0] mbuf_status_q,
    input logic                            wr_desc_push,
    input logic                            wr_desc_full,
    input logic                            wr_desc_ready,
    input logic                            wr_desc_pop,
    input cmb_wr_issue_t                   wr_merge_desc_s1,
    input logic                            wr_poison
);

  localparam int unsigned TagDepth = 32;
  localparam int unsigned History = 32;
  localparam int unsigned Channel = ScIndex / 2;
  localparam int unsigned LocalSc = ScIndex % 2;

  // Free-running parity, equal to the top's cycle_parity because both leave
  // the same synchronized reset
  logic                parity_q;
  logic [ History-1:0] wr_due_q;
  logic [ History-1:0] wr_due_new;
  logic [NumPorts-1:0] fetch_valid;
  logic                wr_dly_legal;

  // Write words still due, bit i in i cycles. Each WR is set at the WR_DLY in
  // force when it was placed, so a later write of PHY_DLY does not move it.
  always_comb begin
    wr_due_new = '0;
    if (sched_dp_wr_issue.valid && wr_dly_legal) begin
      wr_due_new[5'(cfg.wr_dly[Channel])] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      wr_due_q <= '0;
    end else begin
      parity_q <= ~parity_q;
      wr_due_q <= (wr_due_q >> 1) | (wr_due_new >> 1);
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      fetch_valid[p] = dp_port_fetch_req[p].valid;
    end
  end

  assign wr_dly_legal = (cfg.wr_dly[Channel] >= DelayW'(3)) && (cfg.wr_dly[Channel] <= DelayW'(31));

  // Configuration while traffic runs
  a_wr_dly_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.traffic_enable |-> wr_dly_legal);
  a_rd_lat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.traffic_enable |->
      (cfg.rd_lat[Channel] >= DelayW'(1)) && (cfg.rd_lat[Channel] <= DelayW'(31)));

  // Write word exactly WR_DLY cycles after its WR, and no two words due at once
  a_wr_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_dly_legal |-> phy_wrdata_valid == wr_due_q[0]);
  a_wr_due_once :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_due_q & wr_due_new) == '0);

  // Fetch: one port at a time, and only on the parity the scheduler promised.
  // The rule runs inside each channel, so it uses the local subchannel, and
  // the two channels' subchannels of one parity may fetch one port together.
  a_fetch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_valid));

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_fetch_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_valid[p] |-> (((32'(parity_q) + p + LocalSc) % 2) == 0));
  end

  // Merge buffers: filled only when free, written back only when ready, and
  // handed back by their write or by the drop of their scrub
  for (genvar i = 0; i < MergeBufs; i++) begin : g_mbuf
    logic dropped;
    assign dropped = dp_sched_scrub_drop && (dp_sched_scrub_drop_mbuf == MergeBufW'(i));

    a_fill_free :
    assert property (@(posedge clk) disable iff (!rst_n) mbuf_fill[i] |-> !dp_sched_mbuf_ready[i]);
    a_release_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        dp_sched_mbuf_release[i] && !dropped |-> dp_sched_mbuf_ready[i]);
    a_drop_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        dropped |-> dp_sched_mbuf_release[i] && !dp_sched_mbuf_ready[i]);
    a_partial_after_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_dp_wr_issue.valid && (sched_dp_wr_issue.partial || sched_dp_wr_issue.scrub) &&
        (sched_dp_wr_issue.mbuf == MergeBufW'(i)) |-> dp_sched_mbuf_ready[i]);

    // A scrub writes back only a corrected line
    a_scrub_corrected :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_dp_wr_issue.valid && sched_dp_wr_issue.scrub &&
        (sched_dp_wr_issue.mbuf == MergeBufW'(i)) |-> mbuf_status_q[i] == ECC_CORRECTED);
  end

  // Write descriptor FIFO: never full, and holding the descriptor of every due fetch
  a_wr_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_desc_push |-> !wr_desc_full);
  a_wr_desc_present :
  assert property (@(posedge clk) disable iff (!rst_n) wr_desc_ready |-> wr_desc_pop);

  // A full line always gets fresh check symbols
  a_full_write_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_merge_desc_s1.valid && !wr_merge_desc_s1.partial && !wr_merge_desc_s1.scrub |->
      !wr_poison);

  // Tag FIFO
  a_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n) tag_count_q <= 6'(TagDepth));
  a_tag_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tag_wr_ptr_q - tag_rd_ptr_q) == tag_count_q[4:0]);
  a_tag_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dp_rd_tag.valid |-> tag_count_q < 6'(TagDepth));
  a_tag_full_honoured :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_sched_tag_full |=> !sched_dp_rd_tag.valid);

  // Read data without a tag is reported and dropped
  a_orphan_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_rddata_valid && (tag_count_q == '0) |-> ##2
      dp_regs_err.valid && (dp_regs_err.kind == ERR_PHY_PROTOCOL));
  a_orphan_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_rddata_valid && (tag_count_q == '0) |-> ##1 !dp_port_ret.valid);

  a_ret_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_port_ret.valid |-> (dp_port_ret.resp == RESP_OKAY) || (dp_port_ret.resp == RESP_SLVERR));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind cmb_datapath cmb_datapath_chk #(
    .NumPorts(NumPorts),
    .ScIndex (ScIndex)
) u_datapath_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cfg                     (cfg),
    .sched_dp_rd_tag         (sched_dp_rd_tag),
    .sched_dp_wr_issue       (sched_dp_wr_issue),
    .dp_sched_tag_full       (dp_sched_tag_full),
    .dp_sched_mbuf_ready     (dp_sched_mbuf_ready),
    .dp_sched_mbuf_release   (dp_sched_mbuf_release),
    .dp_port_fetch_req       (dp_port_fetch_req),
    .dp_port_ret             (dp_port_ret),
    .phy_wrdata_valid        (phy_wrdata_valid),
    .phy_rddata_valid        (phy_rddata_valid),
    .dp_regs_err             (dp_regs_err),
    .dp_sched_scrub_drop     (dp_sched_scrub_drop),
    .dp_sched_scrub_drop_mbuf(dp_sched_scrub_drop_mbuf),
    .tag_count_q             (u_tag_fifo.count_q),
    .tag_wr_ptr_q            (u_tag_fifo.write_ptr_q),
    .tag_rd_ptr_q            (u_tag_fifo.read_ptr_q),
    .mbuf_fill               (mbuf_fill),
    .mbuf_status_q           (mbuf_status_q),
    .wr_desc_push            (wr_desc_push),
    .wr_desc_full            (wr_desc_full),
    .wr_desc_ready           (wr_desc_ready),
    .wr_desc_pop             (wr_desc_pop),
    .wr_merge_desc_s1        (wr_merge_desc_s1),
    .wr_poison               (wr_poison)
);
