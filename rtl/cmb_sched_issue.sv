// Queue payload and stage three of the scheduler. What only the issued entry
// reads is written into register files at insertion and read with the stage-two
// winners. The registered picks go to the packer with that column and row, the
// CAS gets its auto-precharge, and picks that the tag FIFO, the command list or
// activate blocking stop now are withheld. For the CAS the packer places we
// register the read tag or the write descriptor for the data path.
module cmb_sched_issue
  import cmb_pkg::*;
#(
    parameter int unsigned Depth  = 32,
    parameter int unsigned DepthW = $clog2(Depth)
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,

    // Queue state
    input cmb_queue_entry_t [Depth-1:0] rq_entry,
    input cmb_queue_entry_t [Depth-1:0] wq_entry,
    input logic             [Depth-1:0] rq_ready,
    input logic             [Depth-1:0] wq_ready,
    input logic             [Depth-1:0] rd_in_s3,
    input logic             [Depth-1:0] wr_in_s3,

    // Insertion
    input cmb_line_req_t              ins,
    input logic                       rq_ins_valid,
    input logic                       wq_ins_valid,
    input logic          [DepthW-1:0] rq_ins_idx,
    input logic          [DepthW-1:0] wq_ins_idx,

    // Stage-two winners
    input logic              rd_cas_found,
    input logic              wr_cas_found,
    input logic              rd_act_found,
    input logic              wr_act_found,
    input logic [DepthW-1:0] rd_cas_idx,
    input logic [DepthW-1:0] wr_cas_idx,
    input logic [DepthW-1:0] rd_act_idx,
    input logic [DepthW-1:0] wr_act_idx,

    // Registered picks
    input  cmb_slot_t [ NumPicks-1:0] pick_q,
    input  logic                      cas_wr_q,
    input  logic      [   DepthW-1:0] cas_idx_q,
    input  logic                      act_wr_q,
    input  logic                      maint_ref_q,
    output logic      [QueueIdxW-1:0] rd_partner,

    // Placement and blocking
    input logic                 traffic_ok,
    input logic                 rd_placed,
    input logic                 wr_placed,
    input logic [MergeBufW-1:0] mbuf_alloc,
    input logic [ NumBanks-1:0] ref_act_block,
    input logic                 dp_sched_tag_full,

    output cmb_slot_t     [NumPicks-1:0] sched_pack_pick_s3,
    output cmb_rd_tag_t                  sched_dp_rd_tag,
    output cmb_wr_issue_t                sched_dp_wr_issue
);

  // Payload, written beside the entry. An entry is picked two cycles after its
  // insertion at the earliest, so a read never meets the write of its own entry.
  cmb_queue_payload_t rq_ins_payload;
  cmb_queue_payload_t wq_ins_payload;
  cmb_queue_payload_t rq_cas_payload;
  cmb_queue_payload_t wq_cas_payload;
  logic [RowW-1:0]    rq_act_row;
  logic [RowW-1:0]    wq_act_row;

  always_comb begin
    rq_ins_payload            = '0;
    rq_ins_payload.port       = ins.port;
    rq_ins_payload.rslot      = ins.rslot;
    rq_ins_payload.scrub      = ins.scrub;
    rq_ins_payload.merge      = ins.write;
    rq_ins_payload.row        = ins.row;
    rq_ins_payload.col        = ins.col;
    rq_ins_payload.partner    = QueueIdxW'(wq_ins_idx);

    wq_ins_payload            = '0;
    wq_ins_payload.port       = ins.port;
    wq_ins_payload.wbuf       = ins.wbuf;
    wq_ins_payload.strobe_idx = ins.strobe_idx;
    wq_ins_payload.partial    = ins.partial;
    wq_ins_payload.scrub      = ins.scrub;
    wq_ins_payload.col        = ins.col;
  end

  cmb_ram_rf #(
      .Width($bits(cmb_queue_payload_t)),
      .Depth(Depth),
      .AddrW(DepthW)
  ) u_rd_payload (
      .clk    (clk),
      .wr_en  (rq_ins_valid),
      .wr_addr(rq_ins_idx),
      .wr_data(rq_ins_payload),
      .rd_en  (rd_cas_found),
      .rd_addr(rd_cas_idx),
      .rd_data(rq_cas_payload)
  );

  cmb_ram_rf #(
      .Width($bits(cmb_queue_payload_t)),
      .Depth(Depth),
      .AddrW(DepthW)
  ) u_wr_payload (
      .clk    (clk),
      .wr_en  (wq_ins_valid),
      .wr_addr(wq_ins_idx),
      .wr_data(wq_ins_payload),
      .rd_en  (wr_cas_found),
      .rd_addr(wr_cas_idx),
      .rd_data(wq_cas_payload)
  );

  cmb_ram_rf #(
      .Width(RowW),
      .Depth(Depth),
      .AddrW(DepthW)
  ) u_rd_row (
      .clk    (clk),
      .wr_en  (rq_ins_valid),
      .wr_addr(rq_ins_idx),
      .wr_data(ins.row),
      .rd_en  (rd_act_found),
      .rd_addr(rd_act_idx),
      .rd_data(rq_act_row)
  );

  cmb_ram_rf #(
      .Width(RowW),
      .Depth(Depth),
      .AddrW(DepthW)
  ) u_wr_row (
      .clk    (clk),
      .wr_en  (wq_ins_valid),
      .wr_addr(wq_ins_idx),
      .wr_data(ins.row),
      .rd_en  (wr_act_found),
      .rd_addr(wr_act_idx),
      .rd_data(wq_act_row)
  );


  assign rd_partner = rq_cas_payload.partner;

  // Auto-precharge. The CAS closes its row when no other ready entry hits it and
  // either a ready miss waits on the bank or the page policy is close-page.
  logic cas_other_hit;
  logic cas_miss_waits;
  logic cas_ap;

  always_comb begin
    cas_other_hit  = 1'b0;
    cas_miss_waits = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      logic rq_same;
      logic wq_same;
      rq_same = rq_entry[e].bg == pick_q[PICK_CAS].bg && rq_entry[e].ba == pick_q[PICK_CAS].ba;
      wq_same = wq_entry[e].bg == pick_q[PICK_CAS].bg && wq_entry[e].ba == pick_q[PICK_CAS].ba;
      cas_other_hit |= rq_same && rq_ready[e] && rq_entry[e].row_hit && !rd_in_s3[e];
      cas_other_hit |= wq_same && wq_ready[e] && wq_entry[e].row_hit && !wr_in_s3[e];
      cas_miss_waits |= rq_same && rq_ready[e] && !rq_entry[e].row_hit;
      cas_miss_waits |= wq_same && wq_ready[e] && !wq_entry[e].row_hit;
    end
    cas_ap = !cas_other_hit && (cfg.page_close || cas_miss_waits);
  end

  // Column and row of the picks
  logic [ColLineW-1:0] cas_col;
  logic [    RowW-1:0] act_row;

  assign cas_col = cas_wr_q ? wq_cas_payload.col : rq_cas_payload.col;
  assign act_row = act_wr_q ? wq_act_row : rq_act_row;

  // The tag FIFO, the command list and activate blocking can stop a pick that
  // is already registered, and the entry then simply stays queued.
  always_comb begin
    sched_pack_pick_s3 = pick_q;
    sched_pack_pick_s3[PICK_CAS].ap = cas_ap;
    if (pick_q[PICK_CAS].valid) sched_pack_pick_s3[PICK_CAS].addr[10:4] = cas_col;
    if (pick_q[PICK_ACT].valid) sched_pack_pick_s3[PICK_ACT].addr = act_row;
    if (!traffic_ok) begin
      sched_pack_pick_s3[PICK_CAS].valid = 1'b0;
      sched_pack_pick_s3[PICK_ACT].valid = 1'b0;
      sched_pack_pick_s3[PICK_PRE].valid = 1'b0;
      if (maint_ref_q) sched_pack_pick_s3[PICK_MAINT].valid = 1'b0;
    end
    if (dp_sched_tag_full && !cas_wr_q) sched_pack_pick_s3[PICK_CAS].valid = 1'b0;
    if (ref_act_block[{pick_q[PICK_ACT].bg, pick_q[PICK_ACT].ba}]) begin
      sched_pack_pick_s3[PICK_ACT].valid = 1'b0;
    end
  end

  // Read tag and write descriptor for the cycle the CAS is on the slots
  cmb_rd_tag_t   rd_tag_d;
  cmb_wr_issue_t wr_issue_d;

  always_comb begin
    rd_tag_d = '0;
    if (rd_placed) begin
      rd_tag_d.valid = 1'b1;
      if (rq_cas_payload.merge) begin
        rd_tag_d.dest = rq_cas_payload.scrub ? DEST_SCRUB : DEST_MERGE;
      end else begin
        rd_tag_d.dest = DEST_PORT;
      end
      rd_tag_d.port  = rq_cas_payload.port;
      rd_tag_d.rslot = rq_cas_payload.rslot;
      rd_tag_d.mbuf  = mbuf_alloc;
      rd_tag_d.bg    = pick_q[PICK_CAS].bg;
      rd_tag_d.ba    = pick_q[PICK_CAS].ba;
      rd_tag_d.row   = rq_cas_payload.row;
      rd_tag_d.col   = rq_cas_payload.col;
    end

    wr_issue_d = '0;
    if (wr_placed) begin
      wr_issue_d.valid      = 1'b1;
      wr_issue_d.port       = wq_cas_payload.port;
      wr_issue_d.wbuf       = wq_cas_payload.wbuf;
      wr_issue_d.partial    = wq_cas_payload.partial;
      wr_issue_d.strobe_idx = wq_cas_payload.strobe_idx;
      wr_issue_d.scrub      = wq_cas_payload.scrub;
      wr_issue_d.mbuf       = wq_entry[cas_idx_q].mbuf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dp_rd_tag   <= '0;
      sched_dp_wr_issue <= '0;
    end else begin
      sched_dp_rd_tag   <= rd_tag_d;
      sched_dp_wr_issue <= wr_issue_d;
    end
  end

  // Fields read elsewhere
  logic unused;
  assign unused = ^{cfg, ins.qos, ins.bg, ins.ba, rq_cas_payload.wbuf,
                    rq_cas_payload.strobe_idx, rq_cas_payload.partial, wq_cas_payload.rslot,
                    wq_cas_payload.merge, wq_cas_payload.row, wq_cas_payload.partner};

endmodule
