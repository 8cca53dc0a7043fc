// Request arbiter of one subchannel. The read and write FIFO heads of every port
// and the patrol scrubber take turns in a round-robin that starts after the last
// winner, and a head is only considered when its queue has room. The winner is
// popped in the decision cycle and registered toward the queues.
module cmb_port_arb
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts   = 4,
    // Only the checker reads the queue depth
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned QueueDepth = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic     clk,
    input logic     rst_n,
    // Kept for QoS aging and bandwidth caps, which are not built yet
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Port FIFO heads for this subchannel
    input  cmb_port_req_t [NumPorts-1:0] port_arb_rd_req,
    input  logic          [NumPorts-1:0] port_arb_rd_valid,
    output logic          [NumPorts-1:0] arb_port_rd_ready,
    input  cmb_port_req_t [NumPorts-1:0] port_arb_wr_req,
    input  logic          [NumPorts-1:0] port_arb_wr_valid,
    output logic          [NumPorts-1:0] arb_port_wr_ready,

    // Patrol scrub requests
    input  cmb_port_req_t dp_arb_scrub_req,
    input  logic          dp_arb_scrub_valid,
    output logic          arb_dp_scrub_ready,

    // Queue space, not counting the insertion in flight
    input logic [QueueIdxW:0] sched_arb_rd_free,
    input logic [QueueIdxW:0] sched_arb_wr_free,

    // Insertion
    output cmb_line_req_t arb_sched_ins_req_s2,
    output logic          arb_sched_ins_valid_s2
);

  // Requesters: port p read at 2p, port p write at 2p+1, scrubber last
  localparam int unsigned NumReq = 2 * NumPorts + 1;
  localparam int unsigned ScrubReq = NumReq - 1;
  localparam int unsigned ReqW = $clog2(NumReq);

  logic rd_space;
  logic wr_space;

  assign rd_space = (sched_arb_rd_free != '0);
  assign wr_space = (sched_arb_wr_free != '0);

  // Eligible heads
  // A partial write brings its merge read along, and a scrub is a partial write,
  // so both need a read entry too.
  cmb_port_req_t [NumReq-1:0] req;
  logic          [NumReq-1:0] eligible;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      req[2*p] = port_arb_rd_req[p];
      req[2*p+1] = port_arb_wr_req[p];
      eligible[2*p] = port_arb_rd_valid[p] && rd_space;
      eligible[2*p+1] = port_arb_wr_valid[p] && wr_space &&
          (!port_arb_wr_req[p].partial || rd_space);
    end
    req[ScrubReq]      = dp_arb_scrub_req;
    eligible[ScrubReq] = dp_arb_scrub_valid && wr_space && rd_space;
  end

  // Round-robin
  // The requester after the last winner has the highest priority. The vector is
  // doubled so one priority search covers the wrap.
  logic [    ReqW-1:0] last_q;
  logic [  NumReq-1:0] after_last;
  logic [2*NumReq-1:0] search;
  logic [  NumReq-1:0] grant;
  logic [    ReqW-1:0] grant_idx;
  logic                grant_valid;

  always_comb begin
    for (int r = 0; r < NumReq; r++) after_last[r] = (ReqW'(r) > last_q);
    search = {eligible, eligible & after_last};

    grant_valid = |eligible;
    grant_idx = '0;
    for (int r = 2 * NumReq - 1; r >= 0; r--) begin
      if (search[r]) grant_idx = ReqW'(r % NumReq);
    end

    grant = '0;
    if (grant_valid) grant[grant_idx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_q <= ReqW'(ScrubReq);
    else if (grant_valid) last_q <= grant_idx;
  end

  // Pops
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      arb_port_rd_ready[p] = grant[2*p];
      arb_port_wr_ready[p] = grant[2*p+1];
    end
    arb_dp_scrub_ready = grant[ScrubReq];
  end

  // Address map of the granted request
  cmb_port_req_t grant_req;
  cmb_map_addr_t grant_addr;
  cmb_line_req_t grant_line_req;

  assign grant_req = req[grant_idx];

  cmb_addr_map u_addr_map (
      .cfg           (cfg),
      .split_map_line(grant_req.line),
      .map_split_addr(grant_addr)
  );

  always_comb begin
    grant_line_req            = '0;
    grant_line_req.port       = grant_req.port;
    grant_line_req.write      = grant_req.write;
    grant_line_req.partial    = grant_req.partial;
    grant_line_req.scrub      = grant_req.scrub;
    grant_line_req.wbuf       = grant_req.wbuf;
    grant_line_req.strobe_idx = grant_req.strobe_idx;
    grant_line_req.rslot      = grant_req.rslot;
    grant_line_req.qos        = grant_req.qos;
    grant_line_req.bg         = grant_addr.bg;
    grant_line_req.ba         = grant_addr.ba;
    grant_line_req.row        = grant_addr.row;
    grant_line_req.col        = grant_addr.col;
  end

  // Insertion register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_sched_ins_valid_s2 <= 1'b0;
    else arb_sched_ins_valid_s2 <= grant_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_sched_ins_req_s2 <= '0;
    else if (grant_valid) arb_sched_ins_req_s2 <= grant_line_req;
  end

endmodule
