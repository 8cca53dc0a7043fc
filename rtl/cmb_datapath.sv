// Subchannel data path between the ports and the PHY. Write descriptors wait
// in a delay line until their port fetch is due, and the fetched line is
// merged with a merge buffer, encoded and registered so it meets the PHY
// exactly wr_dly cycles after its WR. Read words come back in RD order, so a
// tag FIFO names the destination of each decoded line: a port return bank or
// a merge buffer. ECC results are reported to the register block as events.
module cmb_datapath
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter bit          Edge     = 1'b0,
    // verilator lint_off UNUSEDPARAM
    // Kept for the bound checker, which checks the fetch parity rule
    parameter int unsigned ScIndex  = 0
    // verilator lint_on UNUSEDPARAM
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

    // Patrol scrub requests
    output cmb_port_req_t dp_arb_scrub_req,
    output logic          dp_arb_scrub_valid,
    input  logic          arb_dp_scrub_ready,

    output cmb_err_event_t dp_regs_err
);

  // The fetch goes out wr_dly - 2 cycles after the WR, so the delay line needs
  // one stage per cycle of the longest programmed delay (wr_dly 31).
  localparam int unsigned MaxWrDly = 31;
  localparam int unsigned WrStages = MaxWrDly - 2;
  localparam int unsigned WrStageW = $clog2(WrStages);

  localparam int unsigned TagDepth = 32;
  localparam int unsigned TagPtrW = $clog2(TagDepth);

  // ---------------------------------------------------------------------------
  // Write descriptor delay line
  // ---------------------------------------------------------------------------

  // A descriptor is inserted at the stage from which it reaches stage 0 in its
  // fetch cycle, and stage 0 drives the fetch. Stages above the insertion
  // point stay empty while wr_dly is static, so the shift never collides.
  cmb_wr_issue_t [WrStages-1:0] wr_delay_q;
  cmb_wr_issue_t [WrStages-1:0] wr_delay_d;
  logic          [WrStageW-1:0] wr_insert_stage;

  always_comb begin
    if (cfg.wr_dly <= DelayW'(3)) begin
      wr_insert_stage = '0;
    end else if (cfg.wr_dly >= DelayW'(MaxWrDly)) begin
      wr_insert_stage = WrStageW'(WrStages - 1);
    end else begin
      wr_insert_stage = WrStageW'(cfg.wr_dly - DelayW'(3));
    end
  end

  always_comb begin
    for (int k = 0; k < WrStages; k++) begin
      if (k == WrStages - 1) begin
        wr_delay_d[k] = '0;
      end else begin
        wr_delay_d[k] = wr_delay_q[k+1];
      end
      if (sched_dp_wr_issue.valid && (wr_insert_stage == WrStageW'(k))) begin
        wr_delay_d[k] = sched_dp_wr_issue;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_delay_q <= '0;
    end else begin
      wr_delay_q <= wr_delay_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Port fetch (cycle f)
  // ---------------------------------------------------------------------------

  cmb_wr_issue_t wr_fetch_desc;
  cmb_wr_issue_t wr_merge_desc_s1;

  assign wr_fetch_desc = wr_delay_q[0];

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

  logic            [MergeBufs-1:0][LineW-1:0] mbuf_data_q;
  cmb_ecc_status_e [MergeBufs-1:0]            mbuf_status_q;
  logic            [MergeBufs-1:0]            mbuf_ready_q;
  logic            [MergeBufs-1:0]            mbuf_fill;
  logic            [MergeBufs-1:0]            mbuf_release;

  // ---------------------------------------------------------------------------
  // Merge and encode (cycle f + 1)
  // ---------------------------------------------------------------------------

  cmb_fetch_data_t                            wr_fetch_data;
  logic                                       wr_use_mbuf;
  logic            [LineBytes-1:0]            wr_strobe;
  logic            [    LineW-1:0]            wr_merge_line;
  logic                                       wr_poison;
  logic            [ PhyDataW-1:0]            wr_enc_word;
  logic            [ PhyDataW-1:0]            phy_wrdata_q;
  logic                                       phy_wrdata_valid_q;

  assign wr_fetch_data = port_dp_fetch_data[wr_merge_desc_s1.port];
  assign wr_use_mbuf   = wr_merge_desc_s1.partial || wr_merge_desc_s1.scrub;

  // A full line ignores the merge buffer whatever strobes come back, and a
  // scrub writes the merge buffer alone.
  always_comb begin
    if (wr_merge_desc_s1.scrub) begin
      wr_strobe = '0;
    end else if (wr_merge_desc_s1.partial) begin
      wr_strobe = wr_fetch_data.strobe;
    end else begin
      wr_strobe = '1;
    end
  end

  always_comb begin
    for (int b = 0; b < LineBytes; b++) begin
      wr_merge_line[8*b+:8] = wr_strobe[b] ? wr_fetch_data.data[8*b+:8] :
          mbuf_data_q[wr_merge_desc_s1.mbuf][8*b+:8];
    end
  end

  assign wr_poison = wr_use_mbuf &&
      ((mbuf_status_q[wr_merge_desc_s1.mbuf] == ECC_UNCORRECTABLE) ||
       (mbuf_status_q[wr_merge_desc_s1.mbuf] == ECC_POISONED));

  cmb_ecc_line_enc #(
      .EDGE(Edge)
  ) u_line_enc (
      .wr_enc_line  (wr_merge_line),
      .wr_enc_poison(wr_poison),
      .enc_phy_word (wr_enc_word)
  );

  always_ff @(posedge clk) begin
    if (wr_merge_desc_s1.valid) begin
      phy_wrdata_q <= wr_enc_word;
    end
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

  // The fetch cycle reads the merge buffer, so it can be handed back now
  always_comb begin
    for (int i = 0; i < MergeBufs; i++) begin
      mbuf_release[i] = wr_merge_desc_s1.valid && wr_use_mbuf &&
          (wr_merge_desc_s1.mbuf == MergeBufW'(i));
    end
  end

  assign dp_sched_mbuf_release = mbuf_release;

  // ---------------------------------------------------------------------------
  // Read tag FIFO
  // ---------------------------------------------------------------------------

  cmb_rd_tag_t [TagDepth-1:0] tag_mem_q;
  logic        [ TagPtrW-1:0] tag_wr_ptr_q;
  logic        [ TagPtrW-1:0] tag_rd_ptr_q;
  logic        [   TagPtrW:0] tag_count_q;
  logic                       tag_push;
  logic                       tag_pop;
  logic                       tag_empty;
  logic                       rd_orphan;

  assign tag_empty = (tag_count_q == '0);
  assign tag_push = sched_dp_rd_tag.valid && (tag_count_q != (TagPtrW + 1)'(TagDepth));
  assign tag_pop = phy_rddata_valid && !tag_empty;
  assign rd_orphan = phy_rddata_valid && tag_empty;

  // Full already counts a RD on phy_slot this cycle, because the scheduler
  // places the next one now and a word in flight is not yet popped. This
  // costs one cycle in 33 only at rd_lat 31.
  assign dp_sched_tag_full = (tag_count_q == (TagPtrW + 1)'(TagDepth)) ||
      ((tag_count_q == (TagPtrW + 1)'(TagDepth - 1)) && sched_dp_rd_tag.valid);

  always_ff @(posedge clk) begin
    if (tag_push) begin
      tag_mem_q[tag_wr_ptr_q] <= sched_dp_rd_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr_ptr_q <= '0;
    end else if (tag_push) begin
      tag_wr_ptr_q <= tag_wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_rd_ptr_q <= '0;
    end else if (tag_pop) begin
      tag_rd_ptr_q <= tag_rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count_q <= '0;
    end else if (tag_push != tag_pop) begin
      tag_count_q <= tag_push ? tag_count_q + 1'b1 : tag_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Input register (cycle t + rd_lat) and decode (cycle t + rd_lat + 1)
  // ---------------------------------------------------------------------------

  // The word is registered before the decoder, so the syndrome logic does not
  // add to the PHY's own output delay. The tag leaves the FIFO at the input.
  logic            [  PhyDataW-1:0] rd_word_s1;
  logic                             rd_valid_s1;
  logic                             rd_orphan_s1;
  cmb_rd_tag_t                      rd_tag_s1;
  logic                             rd_valid_s2;
  logic                             rd_orphan_s2;
  cmb_rd_tag_t                      rd_tag_s2;
  logic            [     LineW-1:0] rd_line_s2;
  cmb_ecc_status_e                  rd_status_s2;
  logic            [EccDeviceW-1:0] rd_device_s2;

  always_ff @(posedge clk) begin
    if (tag_pop) begin
      rd_word_s1 <= phy_rddata;
      rd_tag_s1  <= tag_mem_q[tag_rd_ptr_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1  <= 1'b0;
      rd_orphan_s1 <= 1'b0;
    end else begin
      rd_valid_s1  <= tag_pop;
      rd_orphan_s1 <= rd_orphan;
    end
  end

  cmb_ecc_line_dec #(
      .EDGE(Edge)
  ) u_line_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_dec_valid(rd_valid_s1),
      .phy_dec_word (rd_word_s1),
      .dec_valid_q  (rd_valid_s2),
      .dec_line_q   (rd_line_s2),
      .dec_status_q (rd_status_s2),
      .dec_device_q (rd_device_s2)
  );

  always_ff @(posedge clk) begin
    if (rd_valid_s1) begin
      rd_tag_s2 <= rd_tag_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_orphan_s2 <= 1'b0;
    end else begin
      rd_orphan_s2 <= rd_orphan_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Route (cycle t + rd_lat + 2)
  // ---------------------------------------------------------------------------

  logic rd_bad_s2;
  logic rd_to_port_s2;
  logic rd_to_mbuf_s2;

  assign rd_bad_s2 = (rd_status_s2 == ECC_UNCORRECTABLE) || (rd_status_s2 == ECC_POISONED);
  assign rd_to_port_s2 = rd_valid_s2 && (rd_tag_s2.dest == DEST_PORT);

  // Scrub reads land in a merge buffer too
  assign rd_to_mbuf_s2 = rd_valid_s2 && (rd_tag_s2.dest != DEST_PORT);

  // The decoder output register feeds the return banks directly, so the route
  // stage adds no 512-bit register.
  always_comb begin
    dp_port_ret.valid = rd_to_port_s2;
    dp_port_ret.port  = rd_tag_s2.port;
    dp_port_ret.rslot = rd_tag_s2.rslot;
    dp_port_ret.resp  = rd_bad_s2 ? RESP_SLVERR : RESP_OKAY;
    dp_port_ret.data  = rd_line_s2;
  end

  // Merge buffer fill and release
  always_comb begin
    for (int i = 0; i < MergeBufs; i++) begin
      mbuf_fill[i] = rd_to_mbuf_s2 && (rd_tag_s2.mbuf == MergeBufW'(i));
    end
  end

  for (genvar i = 0; i < MergeBufs; i++) begin : g_mbuf
    always_ff @(posedge clk) begin
      if (mbuf_fill[i]) begin
        mbuf_data_q[i] <= rd_line_s2;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mbuf_status_q[i] <= ECC_CLEAN;
      end else if (mbuf_fill[i]) begin
        mbuf_status_q[i] <= rd_status_s2;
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

  assign dp_sched_mbuf_ready = mbuf_ready_q;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------

  cmb_err_event_t err_event_d;
  cmb_err_event_t err_event_q;

  always_comb begin
    err_event_d = '0;
    if (rd_orphan_s2) begin
      err_event_d.valid = 1'b1;
      err_event_d.kind  = ERR_PHY_PROTOCOL;
    end else if (rd_valid_s2 && (rd_status_s2 != ECC_CLEAN)) begin
      err_event_d.valid = 1'b1;
      err_event_d.bg    = rd_tag_s2.bg;
      err_event_d.ba    = rd_tag_s2.ba;
      err_event_d.row   = rd_tag_s2.row;
      err_event_d.col   = rd_tag_s2.col;
      unique case (rd_status_s2)
        ECC_CORRECTED: begin
          err_event_d.kind   = ERR_CORRECTED;
          err_event_d.device = rd_device_s2;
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

  assign dp_regs_err              = err_event_q;

  // ---------------------------------------------------------------------------
  // Patrol scrub hooks, tied off until the scrubber is built
  // ---------------------------------------------------------------------------

  assign dp_arb_scrub_req         = '0;
  assign dp_arb_scrub_valid       = 1'b0;
  assign dp_sched_scrub_drop      = 1'b0;
  assign dp_sched_scrub_drop_mbuf = '0;

  // Unused inputs and fields
  logic unused_bits;
  assign unused_bits = ^{
    cfg,
    arb_dp_scrub_ready,
    rd_tag_s2.valid,
    wr_merge_desc_s1.wbuf,
    wr_merge_desc_s1.strobe_idx
  };

endmodule
