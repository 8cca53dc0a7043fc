// Write side of an AXI port. AW bursts are split into line runs, and the W
// beats of each run are merged under their strobes into a half-line assembly
// register. The write buffer keeps each half of its 32 lines in a RAM of its
// own, so a finished half is written there on its own (a fetch from a
// subchannel wins both RAMs). When the run ends, its strobes go to a register
// file at the line's index and its request enters the FIFO of its subchannel.
// B leaves in AW order once every line of its burst has been taken by an
// arbiter or dropped as out of range.
module cmb_axi_port_wr
  import cmb_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumSc     = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    // Only the capacity is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [LineAddrW-1:0] sc_mask,
    input logic                     traffic_ready,

    // AXI write address
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [  AxiIdW-1:0] s_axi_awid,
    input  logic [AxiAddrW-1:0] s_axi_awaddr,
    input  logic [ AxiLenW-1:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic [ AxiQosW-1:0] s_axi_awqos,

    // AXI write data
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    input  logic [AxiDataW-1:0] s_axi_wdata,
    input  logic [AxiStrbW-1:0] s_axi_wstrb,

    // AXI write response
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [AxiIdW-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,

    // Write line requests
    output cmb_port_req_t [NumSc-1:0] port_arb_wr_req,
    output logic          [NumSc-1:0] port_arb_wr_valid,
    input  logic          [NumSc-1:0] arb_port_wr_ready,

    // Write data fetch. Every buffer line keeps its own strobes, so the
    // partial flag and strobe index of a fetch are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmb_fetch_req_t  [NumSc-1:0] dp_port_fetch_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output cmb_fetch_data_t             port_dp_fetch_data,

    output logic wr_idle
);

  localparam int unsigned FifoDepth = 2;
  localparam int unsigned Bursts = 8;
  localparam int unsigned BurstW = $clog2(Bursts);
  localparam int unsigned UserW = BurstW + AxiQosW;
  localparam int unsigned HalfW = LineW / 2;
  localparam int unsigned HalfBytes = LineBytes / 2;
  localparam int unsigned HalfOffsetW = LineOffsetW - 1;

  // A finished line as its request needs it
  typedef struct packed {
    logic                 sc;
    logic                 out_of_range;
    logic                 last;
    logic [BurstW-1:0]    burst;
    logic [AxiQosW-1:0]   qos;
    logic [LineAddrW-1:0] line;
  } line_info_t;

  // Fields of a request that differ between lines
  typedef struct packed {
    logic [BurstW-1:0]    burst;
    logic                 partial;
    logic [WriteBufW-1:0] wbuf;
    logic [AxiQosW-1:0]   qos;
    logic [LineAddrW-1:0] line;
  } fifo_entry_t;

  // Splitter
  logic                                        split_burst_ready;
  logic                                        split_run_valid;
  logic        [    LineAddrW-1:0]             split_run_line;
  logic        [  LineOffsetW-1:0]             split_run_off;
  logic        [              2:0]             split_run_size;
  logic        [  LineOffsetW-1:0]             split_run_wmask;
  logic        [              6:0]             split_run_count;
  logic                                        split_run_last;
  logic        [        UserW-1:0]             split_run_user;
  logic                                        split_idle;
  logic        [       BurstW-1:0]             split_run_burst;
  logic        [      AxiQosW-1:0]             split_run_qos;
  logic                                        aw_fire;

  // Burst table
  logic        [       Bursts-1:0][AxiIdW-1:0] burst_id_q;
  logic        [       Bursts-1:0]             burst_decerr_q;
  logic        [       Bursts-1:0]             burst_done_q;
  logic        [       Bursts-1:0]             burst_valid_q;
  logic        [       BurstW-1:0]             burst_head_q;
  logic        [       BurstW-1:0]             burst_tail_q;
  logic                                        burst_full_q;
  logic                                        burst_queued;
  logic                                        b_fire;

  // W beat and assembly
  logic        [              6:0]             beat_count_q;
  logic        [  LineOffsetW-1:0]             beat_off_q;
  logic        [  LineOffsetW-1:0]             beat_off;
  logic        [  HalfOffsetW-1:0]             beat_upper;
  logic        [  LineOffsetW-1:0]             beat_aligned;
  logic        [  LineOffsetW-1:0]             beat_next_off;
  logic                                        beat_high;
  logic        [    HalfBytes-1:0]             beat_lanes;
  logic        [    HalfBytes-1:0]             beat_strobe;
  logic                                        beat_ends_run;
  logic                                        w_fire;

  // Half assembly. A half is finished when the run ends or moves on to the
  // other half, and one that cannot be written at once waits in the register.
  logic                                        asm_full_q;
  logic                                        asm_high_q;
  logic                                        asm_last_q;
  logic        [        HalfW-1:0]             asm_data_q;
  logic        [    LineBytes-1:0]             asm_strobe_q;
  logic        [        HalfW-1:0]             asm_data;
  logic        [    LineBytes-1:0]             asm_strobe;
  logic                                        half_done;
  logic                                        half_valid;
  logic                                        half_high;
  logic                                        half_last;
  logic                                        half_room;
  logic                                        half_store;
  logic                                        asm_drain;
  logic                                        line_done;
  logic                                        line_direct;
  logic                                        line_valid;
  logic                                        line_store;
  logic                                        line_partial;
  line_info_t                                  line_info;

  // Write buffer. A line whose first half is written keeps its index.
  logic        [WriteBufLines-1:0]             wbuf_busy_q;
  logic        [    WriteBufW-1:0]             wbuf_alloc;
  logic                                        line_open_q;
  logic        [    WriteBufW-1:0]             line_wbuf_q;
  logic        [    WriteBufW-1:0]             line_wbuf;
  logic        [    WriteBufW-1:0]             wbuf_addr;
  logic                                        fetch_valid;
  logic                                        fetch_sc;
  logic        [    WriteBufW-1:0]             fetch_wbuf;

  // Request FIFOs
  logic        [        NumSc-1:0]             fifo_push;
  logic        [        NumSc-1:0]             fifo_full;
  logic        [        NumSc-1:0]             fifo_empty;
  fifo_entry_t                                 fifo_push_entry;
  fifo_entry_t [        NumSc-1:0]             fifo_head;

  // AW split
  assign s_axi_awready = traffic_ready && split_burst_ready && !burst_full_q;
  assign aw_fire = s_axi_awvalid && s_axi_awready;

  // Runs end at their line end, so a run visits each half of its line once
  cmb_burst_split #(
      .UserW      (UserW),
      .LineEndRuns(1'b1)
  ) u_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .burst_valid(aw_fire),
      .burst_ready(split_burst_ready),
      .burst_addr (s_axi_awaddr),
      .burst_len  (s_axi_awlen),
      .burst_size (s_axi_awsize),
      .burst_kind (s_axi_awburst),
      .burst_user ({burst_tail_q, s_axi_awqos}),
      .run_valid  (split_run_valid),
      .run_line   (split_run_line),
      .run_off    (split_run_off),
      .run_size   (split_run_size),
      .run_wmask  (split_run_wmask),
      .run_count  (split_run_count),
      .run_last   (split_run_last),
      .run_user   (split_run_user),
      .run_advance(line_valid),
      .split_idle (split_idle)
  );

  assign {split_run_burst, split_run_qos} = split_run_user;

  // Byte lanes of the beat. An unaligned first beat starts at its address,
  // every beat ends at the end of its size-aligned container, and a container
  // never spans the two halves of a line.
  assign beat_off = (beat_count_q == '0) ? split_run_off : beat_off_q;
  assign beat_aligned = beat_off & ~((LineOffsetW'(1) << split_run_size) - 1'b1);
  assign beat_upper = beat_aligned[HalfOffsetW-1:0] +
      HalfOffsetW'((LineOffsetW'(1) << split_run_size) - 1'b1);
  assign beat_next_off = (beat_off & ~split_run_wmask) |
      ((beat_aligned + (LineOffsetW'(1) << split_run_size)) & split_run_wmask);
  assign beat_high = beat_off[LineOffsetW-1];
  assign beat_ends_run = (beat_count_q + 1'b1) == split_run_count;

  always_comb begin
    for (int unsigned b = 0; b < HalfBytes; b++) begin
      beat_lanes[b] = (HalfOffsetW'(b) >= beat_off[HalfOffsetW-1:0]) &&
          (HalfOffsetW'(b) <= beat_upper);
    end
  end

  assign beat_strobe = {HalfBytes{w_fire}} & beat_lanes & s_axi_wstrb;

  // W accept and merge. The W channel stops while a finished half waits, so
  // the merged half is also the write data of the buffer, whether the half
  // is written at its last beat or later from the register. A run visits
  // each half at most once. Bytes of a half that no beat wrote are left as
  // they are and carry no strobe.
  // W of an accepted AW is taken even while traffic is off, so the burst can
  // finish and the port can go idle.
  assign s_axi_wready = split_run_valid && !asm_full_q;
  assign w_fire = s_axi_wvalid && s_axi_wready;

  always_comb begin
    asm_strobe = (w_fire && (beat_count_q == '0)) ? '0 : asm_strobe_q;
    if (beat_high) begin
      asm_strobe[LineBytes-1:HalfBytes] = asm_strobe[LineBytes-1:HalfBytes] | beat_strobe;
    end else begin
      asm_strobe[HalfBytes-1:0] = asm_strobe[HalfBytes-1:0] | beat_strobe;
    end
    for (int unsigned b = 0; b < HalfBytes; b++) begin
      asm_data[8*b+:8] = ({8{beat_strobe[b]}} & s_axi_wdata[8*b+:8]) |
          ({8{!beat_strobe[b]}} & asm_data_q[8*b+:8]);
    end
  end

  always_ff @(posedge clk) begin
    asm_data_q <= asm_data;
  end

  // The run stays in the splitter until its line is stored or dropped
  assign line_info.sc = ^(split_run_line & sc_mask);
  assign line_info.out_of_range = {1'b0, split_run_line} >= cfg.capacity;
  assign line_info.last = split_run_last;
  assign line_info.burst = split_run_burst;
  assign line_info.qos = split_run_qos;
  assign line_info.line = split_run_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (w_fire) begin
      beat_count_q <= beat_ends_run ? '0 : beat_count_q + 1'b1;
    end
  end

  // The first beat of a run clears the strobes and ignores the offset
  always_ff @(posedge clk) begin
    asm_strobe_q <= asm_strobe;
    if (w_fire) begin
      beat_off_q <= beat_next_off;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_full_q <= 1'b0;
    end else begin
      if (asm_full_q && half_room) begin
        asm_full_q <= 1'b0;
      end
      if (half_done && !half_room) begin
        asm_full_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (half_done && !half_room) begin
      asm_high_q <= beat_high;
      asm_last_q <= beat_ends_run;
    end
  end

  // Half drain. A fetch owns both RAMs in its cycle. An out-of-range line is
  // dropped here and only marks its burst.
  assign fetch_valid = dp_port_fetch_req[0].valid || dp_port_fetch_req[1].valid;
  assign fetch_sc = !dp_port_fetch_req[0].valid;
  assign fetch_wbuf = dp_port_fetch_req[fetch_sc].wbuf;

  cmb_first_set #(
      .Width(WriteBufLines)
  ) u_wbuf_first (
      .vector(~wbuf_busy_q),
      .index (wbuf_alloc)
  );

  // A half finished by this beat goes straight to the buffer when the RAM is
  // free, so streaming W loses no cycle unless a fetch takes that cycle. The
  // last half of a line also needs room in its FIFO.
  assign half_done = w_fire && (beat_ends_run ||
      (beat_next_off[LineOffsetW-1] != beat_off[LineOffsetW-1]));
  assign half_valid = asm_full_q || half_done;
  assign half_high = asm_full_q ? asm_high_q : beat_high;
  assign half_last = asm_full_q ? asm_last_q : beat_ends_run;
  assign half_room = line_info.out_of_range || (!fetch_valid &&
      (line_open_q || !(&wbuf_busy_q)) && (!half_last || !fifo_full[line_info.sc]));
  assign half_store = half_valid && half_room && !line_info.out_of_range;

  assign asm_drain = asm_full_q && asm_last_q && half_room;
  assign line_done = w_fire && beat_ends_run;
  assign line_direct = line_done && half_room;

  assign line_valid = asm_drain || line_direct;
  assign line_store = line_valid && !line_info.out_of_range;
  assign line_partial = !(&asm_strobe);

  assign line_wbuf = line_open_q ? line_wbuf_q : wbuf_alloc;
  assign wbuf_addr = fetch_valid ? fetch_wbuf : line_wbuf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open_q <= 1'b0;
    end else if (half_store) begin
      line_open_q <= !half_last;
    end
  end

  always_ff @(posedge clk) begin
    if (half_store) begin
      line_wbuf_q <= line_wbuf;
    end
  end

  cmb_ram_sp #(
      .Width(HalfW),
      .Depth(WriteBufLines)
  ) u_wbuf_low (
      .clk  (clk),
      .en   (fetch_valid || (half_store && !half_high)),
      .we   (!fetch_valid),
      .addr (wbuf_addr),
      .wdata(asm_data),
      .rdata(port_dp_fetch_data.data[HalfW-1:0])
  );

  cmb_ram_sp #(
      .Width(HalfW),
      .Depth(WriteBufLines)
  ) u_wbuf_high (
      .clk  (clk),
      .en   (fetch_valid || (half_store && half_high)),
      .we   (!fetch_valid),
      .addr (wbuf_addr),
      .wdata(asm_data),
      .rdata(port_dp_fetch_data.data[LineW-1:HalfW])
  );

  cmb_ram_rf #(
      .Width(LineBytes),
      .Depth(WriteBufLines)
  ) u_strobe (
      .clk    (clk),
      .wr_en  (line_store),
      .wr_addr(line_wbuf),
      .wr_data(asm_strobe),
      .rd_en  (fetch_valid),
      .rd_addr(fetch_wbuf),
      .rd_data(port_dp_fetch_data.strobe)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_busy_q <= '0;
    end else begin
      if (fetch_valid) begin
        wbuf_busy_q[fetch_wbuf] <= 1'b0;
      end
      if (half_store) begin
        wbuf_busy_q[line_wbuf] <= 1'b1;
      end
    end
  end

  // Line requests
  assign fifo_push_entry.burst = line_info.burst;
  assign fifo_push_entry.partial = line_partial;
  assign fifo_push_entry.wbuf = line_wbuf;
  assign fifo_push_entry.qos = line_info.qos;
  assign fifo_push_entry.line = line_info.line;

  for (genvar s = 0; s < NumSc; s++) begin : g_fifo
    assign fifo_push[s] = line_store && (line_info.sc == 1'(s));

    cmb_line_fifo #(
        .Width($bits(fifo_entry_t)),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fifo_push[s]),
        .push_data(fifo_push_entry),
        .full     (fifo_full[s]),
        .pop_valid(port_arb_wr_valid[s]),
        .pop_data (fifo_head[s]),
        .pop_ready(arb_port_wr_ready[s]),
        .empty    (fifo_empty[s])
    );

    always_comb begin
      port_arb_wr_req[s] = '0;
      port_arb_wr_req[s].port = PortIndex[PortW-1:0];
      port_arb_wr_req[s].write = 1'b1;
      port_arb_wr_req[s].partial = fifo_head[s].partial;
      port_arb_wr_req[s].wbuf = fifo_head[s].wbuf;
      port_arb_wr_req[s].qos = fifo_head[s].qos;
      port_arb_wr_req[s].line = fifo_head[s].line;
    end
  end

  // Burst table in AW order. Lines enter the FIFOs in AW order, so a line of
  // the oldest burst still waiting for an arbiter is at the head of its FIFO.
  assign b_fire = s_axi_bvalid && s_axi_bready;

  always_comb begin
    burst_queued = 1'b0;
    for (int unsigned s = 0; s < NumSc; s++) begin
      if (!fifo_empty[s] && (fifo_head[s].burst == burst_head_q)) begin
        burst_queued = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q  <= '0;
      burst_head_q   <= '0;
      burst_tail_q   <= '0;
      burst_full_q   <= 1'b0;
      burst_decerr_q <= '0;
      burst_done_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < Bursts; e++) begin
        if (line_valid && (line_info.burst == BurstW'(e))) begin
          if (line_info.out_of_range) begin
            burst_decerr_q[e] <= 1'b1;
          end
          if (line_info.last) begin
            burst_done_q[e] <= 1'b1;
          end
        end
      end
      if (b_fire) begin
        burst_valid_q[burst_head_q] <= 1'b0;
        burst_head_q <= burst_head_q + 1'b1;
      end
      if (aw_fire) begin
        burst_valid_q[burst_tail_q] <= 1'b1;
        burst_decerr_q[burst_tail_q] <= 1'b0;
        burst_done_q[burst_tail_q] <= 1'b0;
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (aw_fire != b_fire) begin
        burst_full_q <= aw_fire && ((burst_tail_q + 1'b1) == burst_head_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      burst_id_q[burst_tail_q] <= s_axi_awid;
    end
  end

  assign s_axi_bvalid = burst_valid_q[burst_head_q] && burst_done_q[burst_head_q] && !burst_queued;
  assign s_axi_bid = burst_id_q[burst_head_q];
  assign s_axi_bresp = burst_decerr_q[burst_head_q] ? RESP_DECERR : RESP_OKAY;

  assign wr_idle = split_idle && !asm_full_q && (&fifo_empty) && !(|wbuf_busy_q) &&
      !(|burst_valid_q);

endmodule
