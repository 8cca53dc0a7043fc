// Subchannel data path between the ports and the PHY. Write descriptors wait
// in a delay line until their port fetch is due, and the fetched line is
// merged with a merge buffer, encoded and registered so it meets the PHY
// exactly wr_dly cycles after its WR. Read words come back in RD order, so a
// tag FIFO names the destination of each line, which is decoded and routed in
// the cycle after the word is registered: to a port return bank, to a merge
// buffer, or, for a scrub whose line needs no write-back, to the scheduler as
// a drop.
module cmb_datapath
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter bit          Edge     = 1'b0,
    parameter int unsigned ScIndex  = 0
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,

    // Commands placed by the scheduler
    input  cmb_rd_tag_t                   sched_dp_rd_tag,
    input  cmb_wr_issue_t                 sched_dp_wr_issue,
    output logic                          dp_sched_tag_full,
    output logic          [MergeBufs-1:0] dp_sched_mbuf_ready,
    output logic          [MergeBufs-1:0] dp_sched_mbuf_release,
    output logic                          dp_sched_scrub_drop,
    output logic          [MergeBufW-1:0] dp_sched_scrub_drop_mbuf,

    // Port write buffers and return banks
    output cmb_fetch_req_t  [NumPorts-1:0] dp_port_fetch_req,
    input  cmb_fetch_data_t [NumPorts-1:0] port_dp_fetch_data,
    output cmb_ret_t                       dp_port_ret,

    // PHY data
    output logic [PhyDataW-1:0] phy_wrdata,
    output logic                phy_wrdata_valid,
    input  logic [PhyDataW-1:0] phy_rddata,
    input  logic                phy_rddata_valid,

    output cmb_err_event_t dp_regs_err
);

  // The fetch goes out wr_dly - 2 cycles after the WR, so the delay line needs
  // one stage per cycle of the longest programmed delay (wr_dly 31). Each
  // channel has its own PHY and so its own wr_dly.
  localparam int unsigned Channel = ScIndex / 2;
  localparam int unsigned MaxWrDly = 31;
  localparam int unsigned WrStages = MaxWrDly - 2;
  localparam int unsigned WrStageW = $clog2(WrStages);

  localparam int unsigned WrDescDepth = 32;
  localparam int unsigned TagDepth = 32;
  localparam int unsigned TagW = $bits(cmb_rd_tag_t);

  // Merge buffers are kept in 64-bit register file slices
  localparam int unsigned SliceW = 64;
  localparam int unsigned Slices = LineW / SliceW;

  // ---------------------------------------------------------------------------
  // Write descriptor delay line
  // ---------------------------------------------------------------------------

  // A due bit is inserted at the stage from which it reaches stage 0 in the
  // fetch cycle. Stages above the insertion point stay empty while wr_dly is
  // static, so the shift never collides. Fetches keep the order of their WRs,
  // so the descriptors wait in a FIFO and leave it in the cycle before their
  // fetch. At wr_dly 3 that is the WR's own cycle, so the descriptor takes a
  // register instead.
  logic          [WrStages-1:0] wr_due_q;
  logic          [WrStages-1:0] wr_due_d;
  logic          [WrStageW-1:0] wr_insert_stage;
  logic                         wr_short;
  logic                         wr_desc_push;
  logic                         wr_desc_pop;
  logic                         wr_desc_full;
  logic                         wr_desc_empty;
  logic                         wr_desc_ready;
  cmb_wr_issue_t                wr_desc_head;
  cmb_wr_issue_t                wr_issue_q;

  always_comb begin
    if (cfg.wr_dly[Channel] <= DelayW'(3)) begin
      wr_insert_stage = '0;
    end else if (cfg.wr_dly[Channel] >= DelayW'(MaxWrDly)) begin
      wr_insert_stage = WrStageW'(WrStages - 1);
    end else begin
      wr_insert_stage = WrStageW'(cfg.wr_dly[Channel] - DelayW'(3));
    end
  end

  assign wr_short = wr_insert_stage == '0;

  always_comb begin
    for (int k = 0; k < WrStages; k++) begin
      if (k == WrStages - 1) begin
        wr_due_d[k] = 1'b0;
      end else begin
        wr_due_d[k] = wr_due_q[k+1];
      end
      if (sched_dp_wr_issue.valid && (wr_insert_stage == WrStageW'(k))) begin
        wr_due_d[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_due_q <= '0;
    end else begin
      wr_due_q <= wr_due_d;
    end
  end

  assign wr_desc_push  = sched_dp_wr_issue.valid && !wr_short;
  assign wr_desc_ready = wr_due_q[1] && !wr_short;

  cmb_line_fifo #(
      .Width   ($bits(cmb_wr_issue_t)),
      .Depth   (WrDescDepth),
      .RamStore(1'b1)
  ) u_wr_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wr_desc_push),
      .push_data(sched_dp_wr_issue),
      .full     (wr_desc_full),
      .pop_valid(wr_desc_pop),
      .pop_data (wr_desc_head),
      .pop_ready(wr_desc_ready),
      .empty    (wr_desc_empty)
  );

  always_ff @(posedge clk) begin
    if (sched_dp_wr_issue.valid) begin
      wr_issue_q <= sched_dp_wr_issue;
    end
  end

  // ---------------------------------------------------------------------------
  // Port fetch and merge buffer read (cycle f)
  // ---------------------------------------------------------------------------

  cmb_wr_issue_t wr_fetch_desc;
  logic          wr_fetch_mbuf;
  cmb_wr_issue_t wr_merge_desc_s1;

  always_comb begin
    wr_fetch_desc       = wr_short ? wr_issue_q : wr_desc_head;
    wr_fetch_desc.valid = wr_due_q[0];
  end

  assign wr_fetch_mbuf = wr_fetch_desc.valid && (wr_fetch_desc.partial || wr_fetch_desc.scrub);

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      dp_port_fetch_req[p].valid = wr_fetch_desc.valid && !wr_fetch_desc.scrub &&
          (wr_fetch_desc.port == PortW'(p));
      dp_port_fetch_req[p].wbuf = wr_fetch_desc.wbuf;
      dp_port_fetch_req[p].partial = wr_fetch_desc.partial;
      dp_port_fetch_req[p].strobe_idx = wr_fetch_desc.strobe_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_merge_desc_s1 <= '0;
    end else begin
      wr_merge_desc_s1 <= wr_fetch_desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Merge buffers
  // ---------------------------------------------------------------------------

  logic            [MergeBufs-1:0] mbuf_fill;
  logic                            mbuf_write;
  logic            [MergeBufW-1:0] mbuf_write_idx;
  logic            [    LineW-1:0] mbuf_write_line;
  logic            [    LineW-1:0] mbuf_read_line;
  cmb_ecc_status_e [MergeBufs-1:0] mbuf_status_q;
  logic            [MergeBufs-1:0] mbuf_ready_q;
  logic            [MergeBufs-1:0] mbuf_release;

  // The line is read in the fetch cycle and arrives with the port's data
  for (genvar i = 0; i < Slices; i++) begin : g_mbuf_slice
    cmb_ram_rf #(
        .Width(SliceW),
        .Depth(MergeBufs),
        .AddrW(MergeBufW)
    ) u_mbuf_ram (
        .clk    (clk),
        .wr_en  (mbuf_write),
        .wr_addr(mbuf_write_idx),
        .wr_data(mbuf_write_line[i*SliceW+:SliceW]),
        .rd_en  (wr_fetch_mbuf),
        .rd_addr(wr_fetch_desc.mbuf),
        .rd_data(mbuf_read_line[i*SliceW+:SliceW])
    );
  end

  // ---------------------------------------------------------------------------
  // Merge and encode (cycle f + 1)
  // ---------------------------------------------------------------------------

  logic                                wr_use_mbuf;
  logic [ NumPorts-1:0][LineBytes-1:0] wr_take_port;
  logic [LineBytes-1:0]                wr_take_mbuf;
  logic [    LineW-1:0]                wr_merge_line;
  logic                                wr_poison;
  logic [ PhyDataW-1:0]                wr_enc_word;
  logic [ PhyDataW-1:0]                phy_wrdata_q;
  logic                                phy_wrdata_valid_q;

  assign wr_use_mbuf = wr_merge_desc_s1.partial || wr_merge_desc_s1.scrub;

  // Byte selects, one-hot over the ports and the merge buffer. A full line
  // ignores the merge buffer whatever strobes come back, and a scrub takes the
  // merge buffer alone. A poisoned line takes nothing, because the encoder
  // ORs the poison words onto a cleared line.
  always_comb begin
    for (int b = 0; b < LineBytes; b++) begin
      wr_take_mbuf[b] = !wr_poison;
      for (int p = 0; p < NumPorts; p++) begin
        wr_take_port[p][b] = !wr_merge_desc_s1.scrub && !wr_poison &&
            (wr_merge_desc_s1.port == PortW'(p)) &&
            (!wr_merge_desc_s1.partial || port_dp_fetch_data[p].strobe[b]);
        if (wr_take_port[p][b]) wr_take_mbuf[b] = 1'b0;
      end
    end
  end

  // Merge as one AND-OR per bit, which maps to fewer cells than a port mux
  // followed by a strobe mux
  always_comb begin
    for (int b = 0; b < LineBytes; b++) begin
      wr_merge_line[8*b+:8] = wr_take_mbuf[b] ? mbuf_read_line[8*b+:8] : '0;
      for (int p = 0; p < NumPorts; p++) begin
        wr_merge_line[8*b+:8] |= wr_take_port[p][b] ? port_dp_fetch_data[p].data[8*b+:8] : '0;
      end
    end
  end

  assign wr_poison = wr_use_mbuf &&
      ((mbuf_status_q[wr_merge_desc_s1.mbuf] == ECC_UNCORRECTABLE) ||
       (mbuf_status_q[wr_merge_desc_s1.mbuf] == ECC_POISONED));

  cmb_ecc_line_enc #(
      .EDGE           (Edge),
      .CLEAR_ON_POISON(1'b1)
  ) u_line_enc (
      .wr_enc_line  (wr_merge_line),
      .wr_enc_poison(wr_poison),
      .enc_phy_word (wr_enc_word)
  );

  // The word is loaded in every cycle, because an enable would cost a mux per
  // bit and phy_wrdata_valid marks the cycles that hold a word.
  always_ff @(posedge clk) begin
    phy_wrdata_q <= wr_enc_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_wrdata_valid_q <= 1'b0;
    end else begin
      phy_wrdata_valid_q <= wr_merge_desc_s1.valid;
    end
  end

  assign phy_wrdata       = phy_wrdata_q;
  assign phy_wrdata_valid = phy_wrdata_valid_q;

  // ---------------------------------------------------------------------------
  // Read tag FIFO
  // ---------------------------------------------------------------------------

  logic        tag_pop_valid;
  logic        tag_empty;
  logic        tag_pop;
  logic        tag_full;
  logic        rd_orphan;
  cmb_rd_tag_t rd_tag_s1;

  // Full keeps one entry back for a RD that is on phy_slot this cycle, whose
  // tag arrives in the next one. The tag leaves the register file one cycle
  // after its pop, together with the registered read word.
  cmb_line_fifo #(
      .Width   (TagW),
      .Depth   (TagDepth),
      .RamStore(1'b1),
      .Reserve (1)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sched_dp_rd_tag.valid),
      .push_data(sched_dp_rd_tag),
      .full     (tag_full),
      .pop_valid(tag_pop_valid),
      .pop_data (rd_tag_s1),
      .pop_ready(phy_rddata_valid),
      .empty    (tag_empty)
  );

  assign tag_pop           = phy_rddata_valid && tag_pop_valid;
  assign rd_orphan         = phy_rddata_valid && tag_empty;
  assign dp_sched_tag_full = tag_full;

  // ---------------------------------------------------------------------------
  // Input register (cycle t + rd_lat), decode and route (cycle t + rd_lat + 1)
  // ---------------------------------------------------------------------------

  logic                             rd_valid_s1;
  logic                             rd_orphan_s1;
  logic            [     LineW-1:0] rd_line_s1;
  cmb_ecc_status_e                  rd_status_s1;
  logic            [EccDeviceW-1:0] rd_device_s1;

  // The decoder registers the word, so the syndrome logic does not add to the
  // PHY's own output delay.
  cmb_ecc_line_dec #(
      .EDGE(Edge)
  ) u_line_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_dec_valid(tag_pop),
      .phy_dec_word (phy_rddata),
      .dec_valid_s1 (rd_valid_s1),
      .dec_line_s1  (rd_line_s1),
      .dec_status_s1(rd_status_s1),
      .dec_device_s1(rd_device_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_orphan_s1 <= 1'b0;
    end else begin
      rd_orphan_s1 <= rd_orphan;
    end
  end

  // Route
  logic rd_bad_s1;
  logic rd_to_port_s1;
  logic rd_to_mbuf_s1;
  logic rd_scrub_drop_s1;

  assign rd_bad_s1 = (rd_status_s1 == ECC_UNCORRECTABLE) || (rd_status_s1 == ECC_POISONED);
  assign rd_to_port_s1 = rd_valid_s1 && (rd_tag_s1.dest == DEST_PORT);

  // A scrub keeps its line only when the line needs writing back
  assign rd_scrub_drop_s1 = rd_valid_s1 && (rd_tag_s1.dest == DEST_SCRUB) &&
      (rd_status_s1 != ECC_CORRECTED);
  assign rd_to_mbuf_s1 = rd_valid_s1 && (rd_tag_s1.dest != DEST_PORT) && !rd_scrub_drop_s1;

  always_comb begin
    dp_port_ret.valid = rd_to_port_s1;
    dp_port_ret.port  = rd_tag_s1.port;
    dp_port_ret.rslot = rd_tag_s1.rslot;
    dp_port_ret.resp  = rd_bad_s1 ? RESP_SLVERR : RESP_OKAY;
    dp_port_ret.data  = rd_line_s1;
  end

  // Merge buffer fill
  assign mbuf_write      = rd_to_mbuf_s1;
  assign mbuf_write_idx  = rd_tag_s1.mbuf;
  assign mbuf_write_line = rd_line_s1;

  always_comb begin
    for (int i = 0; i < MergeBufs; i++) begin
      mbuf_fill[i] = rd_to_mbuf_s1 && (rd_tag_s1.mbuf == MergeBufW'(i));
    end
  end

  // Scrub drop, registered toward the scheduler
  logic                 scrub_drop_q;
  logic [MergeBufW-1:0] scrub_drop_mbuf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_drop_q      <= 1'b0;
      scrub_drop_mbuf_q <= '0;
    end else begin
      scrub_drop_q <= rd_scrub_drop_s1;
      if (rd_scrub_drop_s1) begin
        scrub_drop_mbuf_q <= rd_tag_s1.mbuf;
      end
    end
  end

  assign dp_sched_scrub_drop      = scrub_drop_q;
  assign dp_sched_scrub_drop_mbuf = scrub_drop_mbuf_q;

  // A buffer is handed back when its write has read it, or when its scrub is
  // dropped.
  always_comb begin
    for (int i = 0; i < MergeBufs; i++) begin
      mbuf_release[i] = (wr_merge_desc_s1.valid && wr_use_mbuf &&
                         (wr_merge_desc_s1.mbuf == MergeBufW'(i))) ||
          (scrub_drop_q && (scrub_drop_mbuf_q == MergeBufW'(i)));
    end
  end

  for (genvar i = 0; i < MergeBufs; i++) begin : g_mbuf
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mbuf_status_q[i] <= ECC_CLEAN;
      end else if (mbuf_fill[i]) begin
        mbuf_status_q[i] <= rd_status_s1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mbuf_ready_q[i] <= 1'b0;
      end else if (mbuf_fill[i] || mbuf_release[i]) begin
        mbuf_ready_q[i] <= mbuf_fill[i];
      end
    end
  end

  assign dp_sched_mbuf_ready   = mbuf_ready_q;
  assign dp_sched_mbuf_release = mbuf_release;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------

  cmb_err_event_t err_event_d;
  cmb_err_event_t err_event_q;

  always_comb begin
    err_event_d = '0;
    if (rd_orphan_s1) begin
      err_event_d.valid = 1'b1;
      err_event_d.kind  = ERR_PHY_PROTOCOL;
    end else if (rd_valid_s1 && (rd_status_s1 != ECC_CLEAN)) begin
      err_event_d.valid = 1'b1;
      err_event_d.bg    = rd_tag_s1.bg;
      err_event_d.ba    = rd_tag_s1.ba;
      err_event_d.row   = rd_tag_s1.row;
      err_event_d.col   = rd_tag_s1.col;
      unique case (rd_status_s1)
        ECC_CORRECTED: begin
          err_event_d.kind   = ERR_CORRECTED;
          err_event_d.device = rd_device_s1;
        end
        ECC_UNCORRECTABLE: err_event_d.kind = ERR_UNCORRECTABLE;
        default:           err_event_d.kind = ERR_POISONED;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_event_q <= '0;
    end else begin
      err_event_q <= err_event_d;
    end
  end

  assign dp_regs_err = err_event_q;

  // Unused inputs and fields. The FIFO flags are read by the checker only,
  // because at most WrStages descriptors wait.
  logic unused_bits;
  assign unused_bits = ^{
    cfg,
    wr_desc_pop,
    wr_desc_full,
    wr_desc_empty,
    rd_tag_s1.valid,
    wr_merge_desc_s1.wbuf,
    wr_merge_desc_s1.strobe_idx
  };

endmodule
