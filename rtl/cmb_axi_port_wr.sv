// Write side of an AXI port. AW bursts are split into line runs, and the W
// beats of each run are merged under their strobes into a one-line assembly
// register. A finished line is written to the 32-line write buffer in one
// access (a fetch from a subchannel wins the RAM) and its request enters the
// FIFO of its subchannel, with its strobes in a small table when the line is
// partial. B leaves in AW order once every line of its burst has been taken
// by an arbiter or dropped as out of range.
module cmb_axi_port_wr
  import cmb_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input logic     clk,
    input logic     rst_n,
    input cmb_cfg_t cfg,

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

    // Write data fetch
    input  cmb_fetch_req_t  [NumSc-1:0] dp_port_fetch_req,
    output cmb_fetch_data_t             port_dp_fetch_data,

    output logic wr_idle
);

  localparam int unsigned FifoDepth = 2;
  localparam int unsigned Bursts = 8;
  localparam int unsigned BurstW = $clog2(Bursts);
  localparam int unsigned PendingW = 3;
  localparam int unsigned UserW = BurstW + AxiQosW;
  localparam int unsigned FifoW = BurstW + $bits(cmb_port_req_t);

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic                decerr;
    logic                done;
    logic [PendingW-1:0] pending;
  } burst_entry_t;

  // Finished line waiting for the write buffer
  typedef struct packed {
    cmb_map_addr_t      addr;
    logic [LineAddrW-1:0] line;
    logic               partial;
    logic               last;
    logic [BurstW-1:0]  burst;
    logic [AxiQosW-1:0] qos;
  } line_info_t;

  function automatic logic [WriteBufW-1:0] first_set(logic [WriteBufLines-1:0] vector);
    logic [WriteBufW-1:0] index;
    index = '0;
    for (int i = WriteBufLines - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = WriteBufW'(i);
      end
    end
    return index;
  endfunction

  // Splitter
  logic                                             split_burst_ready;
  logic                                             split_run_valid;
  logic          [    LineAddrW-1:0]                split_run_line;
  logic          [  LineOffsetW-1:0]                split_run_off;
  logic          [              2:0]                split_run_size;
  logic          [  LineOffsetW-1:0]                split_run_wmask;
  logic          [              6:0]                split_run_count;
  logic                                             split_run_last;
  logic          [        UserW-1:0]                split_run_user;
  logic                                             split_idle;
  logic          [       BurstW-1:0]                split_run_burst;
  logic          [      AxiQosW-1:0]                split_run_qos;
  cmb_map_addr_t                                    map_split_addr;
  logic                                             aw_fire;

  // Burst table
  burst_entry_t  [       Bursts-1:0]                burst_q;
  logic          [       Bursts-1:0]                burst_valid_q;
  logic          [       BurstW-1:0]                burst_head_q;
  logic          [       BurstW-1:0]                burst_tail_q;
  logic                                             burst_full_q;
  logic                                             b_fire;
  logic          [       Bursts-1:0][ PendingW-1:0] burst_pending_d;

  // W beat and assembly
  logic          [              6:0]                beat_count_q;
  logic          [  LineOffsetW-1:0]                beat_off_q;
  logic          [  LineOffsetW-1:0]                beat_off;
  logic          [  LineOffsetW-1:0]                beat_upper;
  logic          [  LineOffsetW-1:0]                beat_aligned;
  logic          [    LineBytes-1:0]                beat_lanes;
  logic          [    LineBytes-1:0]                beat_strobe;
  logic                                             beat_ends_run;
  logic                                             w_fire;

  logic                                             asm_full_q;
  logic          [        LineW-1:0]                asm_data_q;
  logic          [    LineBytes-1:0]                asm_strobe_q;
  logic          [        LineW-1:0]                asm_data_d;
  logic          [    LineBytes-1:0]                asm_strobe_d;
  line_info_t                                       asm_info_q;
  logic                                             asm_drain;
  line_info_t                                       run_info;
  logic                                             line_done;
  logic                                             line_direct;
  logic                                             line_valid;
  logic                                             line_store;
  line_info_t                                       line_info;
  logic          [        LineW-1:0]                line_data;
  logic          [    LineBytes-1:0]                line_strobe;

  // Write buffer and strobe table
  logic          [WriteBufLines-1:0]                wbuf_busy_q;
  logic          [    WriteBufW-1:0]                wbuf_alloc;
  logic          [StrobeEntries-1:0]                strobe_busy_q;
  logic          [StrobeEntries-1:0][LineBytes-1:0] strobe_table_q;
  logic          [   StrobeIdxW-1:0]                strobe_alloc;
  logic                                             fetch_valid;
  logic                                             fetch_sc;
  logic          [    WriteBufW-1:0]                fetch_wbuf;
  logic                                             fetch_partial;
  logic          [   StrobeIdxW-1:0]                fetch_strobe_idx;
  logic          [    LineBytes-1:0]                fetch_strobe_q;

  // Request FIFOs
  logic          [        NumSc-1:0]                fifo_push;
  logic          [        NumSc-1:0]                fifo_full;
  logic          [        NumSc-1:0]                fifo_empty;
  logic          [        NumSc-1:0]                fifo_pop;
  logic          [        NumSc-1:0][    FifoW-1:0] fifo_head;
  logic          [        NumSc-1:0][   BurstW-1:0] fifo_head_burst;
  cmb_port_req_t                                    fifo_push_req;

  // AW split and map
  assign s_axi_awready = cfg.traffic_enable && split_burst_ready && !burst_full_q;
  assign aw_fire = s_axi_awvalid && s_axi_awready;

  cmb_burst_split #(
      .UserW(UserW)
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
      .run_advance(w_fire && beat_ends_run),
      .split_idle (split_idle)
  );

  assign {split_run_burst, split_run_qos} = split_run_user;

  cmb_addr_map u_map (
      .cfg           (cfg),
      .split_map_line(split_run_line),
      .map_split_addr(map_split_addr)
  );

  // Byte lanes of the beat. An unaligned first beat starts at its address,
  // every beat ends at the end of its size-aligned container.
  assign beat_off = (beat_count_q == '0) ? split_run_off : beat_off_q;
  assign beat_aligned = beat_off & ~((LineOffsetW'(1) << split_run_size) - 1'b1);
  assign beat_upper = beat_aligned + ((LineOffsetW'(1) << split_run_size) - 1'b1);
  assign beat_ends_run = (beat_count_q + 1'b1) == split_run_count;

  always_comb begin
    for (int unsigned b = 0; b < LineBytes; b++) begin
      beat_lanes[b] = (LineOffsetW'(b) >= beat_off) && (LineOffsetW'(b) <= beat_upper);
    end
  end

  assign beat_strobe = beat_lanes & {2{s_axi_wstrb}};

  // W accept and merge
  assign s_axi_wready = cfg.traffic_enable && split_run_valid && (!asm_full_q || asm_drain);
  assign w_fire = s_axi_wvalid && s_axi_wready;

  always_comb begin
    asm_strobe_d = ((beat_count_q == '0) ? '0 : asm_strobe_q) | beat_strobe;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      asm_data_d[8*b+:8] = beat_strobe[b] ? s_axi_wdata[8*(b%AxiStrbW)+:8] : asm_data_q[8*b+:8];
    end
  end

  assign run_info.addr = map_split_addr;
  assign run_info.line = split_run_line;
  assign run_info.partial = !(&asm_strobe_d);
  assign run_info.last = split_run_last;
  assign run_info.burst = split_run_burst;
  assign run_info.qos = split_run_qos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      beat_off_q   <= '0;
    end else if (w_fire) begin
      beat_count_q <= beat_ends_run ? '0 : beat_count_q + 1'b1;
      beat_off_q <= (beat_off & ~split_run_wmask) |
          ((beat_aligned + (LineOffsetW'(1) << split_run_size)) & split_run_wmask);
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      asm_data_q <= asm_data_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_full_q   <= 1'b0;
      asm_strobe_q <= '0;
      asm_info_q   <= '0;
    end else begin
      if (asm_drain) begin
        asm_full_q <= 1'b0;
      end
      if (w_fire) begin
        asm_strobe_q <= asm_strobe_d;
      end
      if (line_done && !line_direct) begin
        asm_full_q <= 1'b1;
        asm_info_q <= run_info;
      end
    end
  end

  // Line drain. A fetch owns the RAM in its cycle. An out-of-range line is
  // dropped here and only marks its burst.
  assign fetch_valid = dp_port_fetch_req[0].valid || dp_port_fetch_req[1].valid;
  assign fetch_sc = !dp_port_fetch_req[0].valid;
  assign fetch_wbuf = dp_port_fetch_req[fetch_sc].wbuf;
  assign fetch_partial = dp_port_fetch_req[fetch_sc].partial;
  assign fetch_strobe_idx = dp_port_fetch_req[fetch_sc].strobe_idx;
  assign wbuf_alloc = first_set(~wbuf_busy_q);
  assign strobe_alloc = (!strobe_busy_q[0]) ? 2'd0 : (!strobe_busy_q[1]) ? 2'd1 :
      (!strobe_busy_q[2]) ? 2'd2 : 2'd3;

  assign asm_drain = asm_full_q && (asm_info_q.addr.out_of_range ||
      (!fetch_valid && !(&wbuf_busy_q) && (!asm_info_q.partial || !(&strobe_busy_q)) &&
       !fifo_full[asm_info_q.addr.sc]));

  // A line finished by this beat goes straight to the buffer when the RAM and
  // every resource it could need are free, so streaming W loses no cycle to
  // a fetch that falls in the cycle after the last beat. Whether it is partial
  // is not known in time, so a free strobe entry is always required.
  assign line_done = w_fire && beat_ends_run;
  assign line_direct = line_done && !asm_full_q && (map_split_addr.out_of_range ||
      (!fetch_valid && !(&wbuf_busy_q) && !(&strobe_busy_q) && !fifo_full[map_split_addr.sc]));

  assign line_valid = asm_drain || line_direct;
  assign line_info = asm_full_q ? asm_info_q : run_info;
  assign line_data = asm_full_q ? asm_data_q : asm_data_d;
  assign line_strobe = asm_full_q ? asm_strobe_q : asm_strobe_d;
  assign line_store = line_valid && !line_info.addr.out_of_range;

  cmb_ram_sp #(
      .Width(LineW),
      .Depth(WriteBufLines)
  ) u_wbuf (
      .clk  (clk),
      .en   (fetch_valid || line_store),
      .we   (!fetch_valid),
      .addr (fetch_valid ? fetch_wbuf : wbuf_alloc),
      .wdata(line_data),
      .rdata(port_dp_fetch_data.data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_busy_q    <= '0;
      strobe_busy_q  <= '0;
      strobe_table_q <= '0;
      fetch_strobe_q <= '0;
    end else begin
      if (fetch_valid) begin
        wbuf_busy_q[fetch_wbuf] <= 1'b0;
        if (fetch_partial) begin
          strobe_busy_q[fetch_strobe_idx] <= 1'b0;
        end
        fetch_strobe_q <= fetch_partial ? strobe_table_q[fetch_strobe_idx] : '1;
      end
      if (line_store) begin
        wbuf_busy_q[wbuf_alloc] <= 1'b1;
        if (line_info.partial) begin
          strobe_busy_q[strobe_alloc]  <= 1'b1;
          strobe_table_q[strobe_alloc] <= line_strobe;
        end
      end
    end
  end

  assign port_dp_fetch_data.strobe = fetch_strobe_q;

  // Line requests
  always_comb begin
    fifo_push_req = '0;
    fifo_push_req.port = PortIndex[PortW-1:0];
    fifo_push_req.write = 1'b1;
    fifo_push_req.partial = line_info.partial;
    fifo_push_req.wbuf = wbuf_alloc;
    fifo_push_req.strobe_idx = line_info.partial ? strobe_alloc : '0;
    fifo_push_req.qos = line_info.qos;
    fifo_push_req.line = line_info.line;
  end

  for (genvar s = 0; s < NumSc; s++) begin : g_fifo
    assign fifo_push[s] = line_store && (line_info.addr.sc == 1'(s));
    assign fifo_pop[s] = port_arb_wr_valid[s] && arb_port_wr_ready[s];
    assign {fifo_head_burst[s], port_arb_wr_req[s]} = fifo_head[s];

    cmb_line_fifo #(
        .Width(FifoW),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fifo_push[s]),
        .push_data({line_info.burst, fifo_push_req}),
        .full     (fifo_full[s]),
        .pop_valid(port_arb_wr_valid[s]),
        .pop_data (fifo_head[s]),
        .pop_ready(arb_port_wr_ready[s]),
        .empty    (fifo_empty[s])
    );
  end

  // Burst table in AW order. Each entry counts its lines waiting in a FIFO
  // and learns at its last line that no more will come.
  assign b_fire = s_axi_bvalid && s_axi_bready;

  always_comb begin
    for (int unsigned e = 0; e < Bursts; e++) begin
      burst_pending_d[e] = burst_q[e].pending;
      if (line_store && (line_info.burst == BurstW'(e))) begin
        burst_pending_d[e] = burst_pending_d[e] + 1'b1;
      end
      for (int unsigned s = 0; s < NumSc; s++) begin
        if (fifo_pop[s] && (fifo_head_burst[s] == BurstW'(e))) begin
          burst_pending_d[e] = burst_pending_d[e] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q       <= '0;
      burst_valid_q <= '0;
      burst_head_q  <= '0;
      burst_tail_q  <= '0;
      burst_full_q  <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < Bursts; e++) begin
        burst_q[e].pending <= burst_pending_d[e];
        if (line_valid && (line_info.burst == BurstW'(e))) begin
          if (line_info.addr.out_of_range) begin
            burst_q[e].decerr <= 1'b1;
          end
          if (line_info.last) begin
            burst_q[e].done <= 1'b1;
          end
        end
      end
      if (b_fire) begin
        burst_valid_q[burst_head_q] <= 1'b0;
        burst_head_q <= burst_head_q + 1'b1;
      end
      if (aw_fire) begin
        burst_valid_q[burst_tail_q] <= 1'b1;
        burst_q[burst_tail_q].id <= s_axi_awid;
        burst_q[burst_tail_q].decerr <= 1'b0;
        burst_q[burst_tail_q].done <= 1'b0;
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (aw_fire != b_fire) begin
        burst_full_q <= aw_fire && ((burst_tail_q + 1'b1) == burst_head_q);
      end
    end
  end

  assign s_axi_bvalid = burst_valid_q[burst_head_q] && burst_q[burst_head_q].done &&
      (burst_q[burst_head_q].pending == '0);
  assign s_axi_bid = burst_q[burst_head_q].id;
  assign s_axi_bresp = burst_q[burst_head_q].decerr ? RESP_DECERR : RESP_OKAY;

  assign wr_idle = split_idle && !asm_full_q && (&fifo_empty) && !(|wbuf_busy_q) &&
      !(|burst_valid_q);

endmodule
