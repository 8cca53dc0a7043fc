// Request arbiter of one subchannel. The read and write FIFO heads of every port
// and the patrol scrubber compete for one queue insertion per cycle. One aged head
// at a time has the turn and beats every other, and keeps an entry of each queue
// it needs free for itself until it is granted, and the cap unit keeps a line of
// its port for it.
// Other aged heads come next, then the higher QoS, and ties go round-robin over
// the ports from the last winner's. Capped ports and heads whose queue is full
// sit out. The winner is mapped and registered toward the queues.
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
    input cmb_cfg_t cfg,

    // Port FIFO heads for this subchannel
    input  cmb_port_req_t [NumPorts-1:0] port_arb_rd_req,
    input  logic          [NumPorts-1:0] port_arb_rd_valid,
    output logic          [NumPorts-1:0] arb_port_rd_ready,
    input  cmb_port_req_t [NumPorts-1:0] port_arb_wr_req,
    input  logic          [NumPorts-1:0] port_arb_wr_valid,
    output logic          [NumPorts-1:0] arb_port_wr_ready,

    // Bandwidth caps, registered, and the port that holds the turn
    input  logic [NumPorts-1:0] cap_arb_capped,
    output logic [NumPorts-1:0] arb_cap_turn,

    // Patrol scrub requests
    input  cmb_port_req_t dp_arb_scrub_req,
    input  logic          dp_arb_scrub_valid,
    output logic          arb_dp_scrub_ready,

    // Queue space, not counting the insertion in flight
    input logic [QueueIdxW:0] sched_arb_rd_free,
    input logic [QueueIdxW:0] sched_arb_wr_free,

    // Insertion
    output cmb_line_req_t arb_sched_ins_req_s2,
    output logic          arb_sched_ins_valid_s2,

    // Bank of the request granted this cycle, for the timing engine's row read
    output logic [BankW-1:0] arb_timing_ins_bank_s1,
    output logic             arb_timing_ins_valid_s1
);

  // Requesters: port p read at 2p, port p write at 2p+1, scrubber last
  localparam int unsigned NumReq = 2 * NumPorts + 1;
  localparam int unsigned ScrubReq = NumReq - 1;
  localparam int unsigned LevelW = AxiQosW + 1;

  typedef logic [LevelW-1:0] level_t;

  logic rd_space;
  logic wr_space;

  assign rd_space = (sched_arb_rd_free != '0);
  assign wr_space = (sched_arb_wr_free != '0);

  // Heads and the queues they need
  // A partial write brings its merge read along, and a scrub is a partial write,
  // so both need a read entry too.
  cmb_port_req_t [NumReq-1:0] req;
  logic          [NumReq-1:0] valid;
  logic          [NumReq-1:0] capped;
  logic          [NumReq-1:0] needs_rd;
  logic          [NumReq-1:0] needs_wr;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      req[2*p] = port_arb_rd_req[p];
      req[2*p+1] = port_arb_wr_req[p];
      valid[2*p] = port_arb_rd_valid[p];
      valid[2*p+1] = port_arb_wr_valid[p];
      capped[2*p] = cap_arb_capped[p];
      capped[2*p+1] = cap_arb_capped[p];
      needs_rd[2*p] = 1'b1;
      needs_rd[2*p+1] = port_arb_wr_req[p].partial;
      needs_wr[2*p] = 1'b0;
      needs_wr[2*p+1] = 1'b1;
    end
    req[ScrubReq]      = dp_arb_scrub_req;
    valid[ScrubReq]    = dp_arb_scrub_valid;
    capped[ScrubReq]   = 1'b0;
    needs_rd[ScrubReq] = 1'b1;
    needs_wr[ScrubReq] = 1'b1;
  end

  // Turn
  // The first aged head after the last one that had the turn keeps one free entry
  // of each queue it needs for itself. Other heads may take an entry there only
  // while two are free. Otherwise heads that need one entry would take every
  // entry as it frees and a partial write or scrub would never find both. The
  // turn ends only when its head is granted, and then moves on. A capped port
  // keeps it, even with no lines left, because the cap unit holds the port's
  // last lines for the arbiters whose turn it has. Ending the turn there would
  // let the port's lines on other subchannels take every window.
  //
  // The turn is taken from flops only, so that the late queue space and the cap
  // stay a few gates from the pick. An aged head was valid and not granted in the
  // last cycle, and a port head stays until it is granted, so the turn does not
  // wait for valid. Nor does it wait for the partial bit, which an aged write head
  // had in the last cycle too. A scrub request withdrawn by the scrubber keeps the
  // turn for that one cycle.
  logic [NumPorts-1:0] wr_partial_q;
  logic [  NumReq-1:0] aged_q;
  logic [  NumReq-1:0] turn_after_q;
  logic [  NumReq-1:0] turn_aged_after;
  logic [  NumReq-1:0] turn;
  logic [  NumReq-1:0] turn_needs_rd;
  logic [  NumReq-1:0] after_turn;
  logic [NumPorts-1:0] turn_port;
  logic                keep_rd;
  logic                keep_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_partial_q <= '0;
    else begin
      for (int p = 0; p < NumPorts; p++) wr_partial_q[p] <= port_arb_wr_req[p].partial;
    end
  end

  assign turn_aged_after = aged_q & turn_after_q;

  always_comb begin
    if (turn_aged_after != '0) turn = turn_aged_after & (~turn_aged_after + 1'b1);
    else turn = aged_q & (~aged_q + 1'b1);
    for (int p = 0; p < NumPorts; p++) begin
      turn_needs_rd[2*p] = 1'b1;
      turn_needs_rd[2*p+1] = wr_partial_q[p];
      turn_port[p] = turn[2*p] || turn[2*p+1];
    end
    turn_needs_rd[ScrubReq] = 1'b1;
    for (int r = 0; r < NumReq; r++) after_turn[r] = |(turn & ((NumReq'(1) << r) - 1'b1));
    keep_rd = |(turn & turn_needs_rd);
    keep_wr = |(turn & needs_wr);
  end

  assign arb_cap_turn = turn_port;

  // Heads that may go
  logic rd_spare;
  logic wr_spare;
  logic [NumReq-1:0] eligible;

  assign rd_spare = (sched_arb_rd_free > (QueueIdxW + 1)'(1));
  assign wr_spare = (sched_arb_wr_free > (QueueIdxW + 1)'(1));

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      logic rd_ok;
      logic wr_ok;
      rd_ok = (keep_rd && !turn[r]) ? rd_spare : rd_space;
      wr_ok = (keep_wr && !turn[r]) ? wr_spare : wr_space;
      eligible[r] = valid[r] && !capped[r] && (!needs_rd[r] || rd_ok) && (!needs_wr[r] || wr_ok);
    end
  end

  // Levels
  // The turn is on top, and every other aged head shares the level below it. The
  // scrubber's own QoS is ignored.
  level_t [NumReq-1:0] level;

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      if (aged_q[r]) level[r] = {1'b1, AxiQosW'(turn[r])};
      else if (r == ScrubReq) level[r] = '0;
      else level[r] = {1'b0, req[r].qos};
    end
  end

  // Pick
  // Head i beats head j on a higher level, or on an equal level when i comes
  // first in round-robin order. Ties go round-robin over the ports, and
  // port_after_q marks the ports after the last winner's, which come first.
  // The two heads of one port alternate, the direction that did not win last
  // first, so a capped port allowed one cycle in a window cannot hand every
  // line to the same head.
  logic [  NumPorts:0] port_after_q;
  logic [  NumPorts:0] grant_port;
  logic [NumPorts-1:0] last_write_q;
  logic [  NumReq-1:0] grant;
  logic                grant_valid;

  always_comb begin
    grant = eligible;
    for (int i = 0; i < NumReq; i++) begin
      for (int j = i + 1; j < NumReq; j++) begin
        logic i_first;
        logic i_beats_j;
        if (i / 2 == j / 2) i_first = last_write_q[i/2];
        else i_first = port_after_q[i/2] || !port_after_q[j/2];
        i_beats_j = (level[i] > level[j]) || ((level[i] == level[j]) && i_first);
        if (eligible[j] && !i_beats_j) grant[i] = 1'b0;
        if (eligible[i] && i_beats_j) grant[j] = 1'b0;
      end
    end
    grant_valid = |eligible;
    for (int p = 0; p < NumPorts; p++) grant_port[p] = grant[2*p] || grant[2*p+1];
    grant_port[NumPorts] = grant[ScrubReq];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_after_q <= '0;
    else if (grant_valid) begin
      for (int q = 0; q <= NumPorts; q++) begin
        port_after_q[q] <= |(grant_port & (((NumPorts + 1)'(1) << q) - 1'b1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_write_q <= '1;
    else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (grant_port[p]) last_write_q[p] <= grant[2*p+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_after_q <= '0;
    else if (|(grant & turn)) turn_after_q <= after_turn;
  end

  // Waits
  // The aged flag is registered from the next wait, so it is exact in the cycle
  // the wait reaches the limit and the pick only reads a flop.
  logic                        age_on;
  logic [  AgeW-1:0]           age_limit;
  logic [NumReq-1:0][AgeW-1:0] wait_q;
  logic [NumReq-1:0]           wait_next_aged;

  assign age_limit = cfg.arb_age_limit;
  assign age_on    = (age_limit != '0);

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      wait_next_aged[r] = ({1'b0, wait_q[r]} + 1'b1 >= {1'b0, age_limit});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      aged_q <= '0;
    end else begin
      for (int r = 0; r < NumReq; r++) begin
        if (!valid[r] || grant[r]) wait_q[r] <= '0;
        else if (wait_q[r] != '1) wait_q[r] <= wait_q[r] + 1'b1;
        aged_q[r] <= age_on && valid[r] && !grant[r] && wait_next_aged[r];
      end
    end
  end

  // Pops
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      arb_port_rd_ready[p] = grant[2*p];
      arb_port_wr_ready[p] = grant[2*p+1];
    end
    arb_dp_scrub_ready = grant[ScrubReq];
  end

  // Winner and its address map
  // The request is selected by the winner's number, not by the grant bits, so
  // that the buffers of the wide select stay off the ready outputs. It is a mux
  // on the number: compares of the number against each head would be the grant
  // again to synthesis.
  localparam int unsigned ReqIdxW = $clog2(NumReq);

  logic          [   ReqIdxW-1:0] grant_idx;
  cmb_port_req_t                  grant_req;
  cmb_map_addr_t                  grant_addr;
  cmb_line_req_t                  grant_line_req;

  cmb_port_req_t [2**ReqIdxW-1:0] req_by_idx;

  always_comb begin
    grant_idx = '0;
    for (int r = 0; r < NumReq; r++) begin
      if (grant[r]) grant_idx |= ReqIdxW'(r);
    end
  end

  always_comb begin
    req_by_idx = '0;
    for (int r = 0; r < NumReq; r++) req_by_idx[r] = req[r];
    grant_req = grant_valid ? req_by_idx[grant_idx] : '0;
  end

  cmb_addr_map u_addr_map (
      .cfg           (cfg),
      .split_map_line(grant_req.line),
      .map_split_addr(grant_addr)
  );

  // Bank of the winner
  // The timing engine reads the winner's bank in the grant cycle, after the
  // pick and the winner mux. With eight ports that leaves no time for the
  // mapper's select and row hash, so there each bank bit is taken as the parity
  // of the line under one mask that folds its select with the selects of its
  // hashed row bits. The smaller builds keep the mapper's bank and save the
  // masks' cells.
  localparam bit UseBankMasks = NumPorts > 4;

  logic [BankW-1:0] grant_bank;

  if (UseBankMasks) begin : g_bank_masks
    // The masks are rewritten two line bits per cycle while traffic is enabled
    // and are complete 16 cycles after it is enabled, one cycle before a port
    // that has rebuilt its own mask accepts a burst. The map can change only
    // while traffic is disabled and the block is idle, so a rewrite while lines
    // are still in flight stores the values the masks already hold.
    localparam int unsigned BitsPerStep = 2;
    localparam int unsigned Steps = (LineAddrW + BitsPerStep - 1) / BitsPerStep;
    localparam int unsigned StepW = $clog2(Steps);

    logic [BankW-1:0][  MapSelW-1:0] bank_sel;
    logic [BankW-1:0][     RowW-1:0] bank_xor;
    logic [StepW-1:0]                step_q;
    logic [BankW-1:0][LineAddrW-1:0] bank_mask_q;

    if (Steps >= RowW) begin : g_slow_masks
      $error("cmb_port_arb: the bank masks must be complete before a port accepts");
    end

    always_comb begin
      for (int b = 0; b < BaW; b++) begin
        bank_sel[b] = cfg.map.ba_sel[b];
        bank_xor[b] = cfg.map.ba_xor[b];
      end
      for (int b = 0; b < BgW; b++) begin
        bank_sel[BaW+b] = cfg.map.bg_sel[b];
        bank_xor[BaW+b] = cfg.map.bg_xor[b];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) step_q <= '0;
      else if (!cfg.traffic_enable || (step_q == StepW'(Steps - 1))) step_q <= '0;
      else step_q <= step_q + 1'b1;
    end

    // The masks are data, written before any request can be granted
    always_ff @(posedge clk) begin
      if (cfg.traffic_enable) begin
        for (int k = 0; k < BitsPerStep; k++) begin
          logic [MapSelW-1:0] line_bit;
          line_bit = MapSelW'(step_q) * MapSelW'(BitsPerStep) + MapSelW'(k);
          if (line_bit < MapSelW'(LineAddrW)) begin
            for (int b = 0; b < BankW; b++) begin
              logic value;
              value = bank_sel[b] == line_bit;
              for (int i = 0; i < RowW; i++) begin
                value ^= bank_xor[b][i] && (cfg.map.row_sel[i] == line_bit);
              end
              bank_mask_q[b][line_bit] <= value;
            end
          end
        end
      end
    end

    always_comb begin
      for (int b = 0; b < BankW; b++) begin
        grant_bank[b] = ^(grant_req.line & bank_mask_q[b]);
      end
    end

    logic unused_bank;

    assign unused_bank = ^{grant_addr.bg, grant_addr.ba};
  end else begin : g_bank_map
    assign grant_bank = {grant_addr.bg, grant_addr.ba};
  end

  // The port already routed the line by its channel and subchannel bits and
  // range check
  logic unused_map;

  assign unused_map = ^{grant_addr.ch, grant_addr.sc, grant_addr.out_of_range};

  always_comb begin
    grant_line_req                         = '0;
    grant_line_req.port                    = grant_req.port;
    grant_line_req.write                   = grant_req.write;
    grant_line_req.partial                 = grant_req.partial;
    grant_line_req.scrub                   = grant_req.scrub;
    grant_line_req.wbuf                    = grant_req.wbuf;
    grant_line_req.strobe_idx              = grant_req.strobe_idx;
    grant_line_req.rslot                   = grant_req.rslot;
    grant_line_req.qos                     = grant_req.qos;
    {grant_line_req.bg, grant_line_req.ba} = grant_bank;
    grant_line_req.row                     = grant_addr.row;
    grant_line_req.col                     = grant_addr.col;
  end

  assign arb_timing_ins_bank_s1  = grant_bank;
  assign arb_timing_ins_valid_s1 = grant_valid;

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
