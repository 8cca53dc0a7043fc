// Assertions of the port arbiter
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_port_arb_chk
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts   = 4,
    parameter int unsigned QueueDepth = 32
) (
    input logic                         clk,
    input logic                         rst_n,
    // The map fields feed the reference mapper, and the age limit the priority checks
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input cmb_port_req_t [NumPorts-1:0] port_arb_rd_req,
    input logic          [NumPorts-1:0] port_arb_rd_valid,
    input logic          [NumPorts-1:0] arb_port_rd_ready,
    input cmb_port_req_t [NumPorts-1:0] port_arb_wr_req,
    input logic          [NumPorts-1:0] port_arb_wr_valid,
    input logic          [NumPorts-1:0] arb_port_wr_ready,
    input logic          [NumPorts-1:0] cap_arb_capped,
    input logic          [NumPorts-1:0] arb_cap_turn,
    input cmb_port_req_t                dp_arb_scrub_req,
    input logic                         dp_arb_scrub_valid,
    input logic                         arb_dp_scrub_ready,
    input logic          [ QueueIdxW:0] sched_arb_rd_free,
    input logic          [ QueueIdxW:0] sched_arb_wr_free,
    input cmb_line_req_t                arb_sched_ins_req_s2,
    input logic                         arb_sched_ins_valid_s2,
    input logic          [   BankW-1:0] arb_timing_ins_bank_s1,
    input logic                         arb_timing_ins_valid_s1
);

  localparam int unsigned NumReq = 2 * NumPorts + 1;
  localparam int unsigned ScrubReq = NumReq - 1;

  logic          [NumReq-1:0]              ready_all;
  logic          [NumReq-1:0]              valid_all;
  logic          [NumReq-1:0]              capped_all;
  logic          [NumReq-1:0]              room;
  logic          [NumReq-1:0]              uses_rd;
  logic          [NumReq-1:0]              uses_wr;
  logic          [NumReq-1:0][AxiQosW-1:0] qos_all;
  cmb_port_req_t                           granted_req;

  always_comb begin
    granted_req = '0;
    for (int p = 0; p < NumPorts; p++) begin
      ready_all[2*p] = arb_port_rd_ready[p];
      ready_all[2*p+1] = arb_port_wr_ready[p];
      valid_all[2*p] = port_arb_rd_valid[p];
      valid_all[2*p+1] = port_arb_wr_valid[p];
      capped_all[2*p] = cap_arb_capped[p];
      capped_all[2*p+1] = cap_arb_capped[p];
      qos_all[2*p] = port_arb_rd_req[p].qos;
      qos_all[2*p+1] = port_arb_wr_req[p].qos;
      uses_rd[2*p] = 1'b1;
      uses_wr[2*p] = 1'b0;
      uses_rd[2*p+1] = port_arb_wr_req[p].partial;
      uses_wr[2*p+1] = 1'b1;
      if (arb_port_rd_ready[p]) granted_req = port_arb_rd_req[p];
      if (arb_port_wr_ready[p]) granted_req = port_arb_wr_req[p];
    end
    ready_all[ScrubReq] = arb_dp_scrub_ready;
    valid_all[ScrubReq] = dp_arb_scrub_valid;
    capped_all[ScrubReq] = 1'b0;
    qos_all[ScrubReq] = '0;
    uses_rd[ScrubReq] = 1'b1;
    uses_wr[ScrubReq] = 1'b1;
    if (arb_dp_scrub_ready) granted_req = dp_arb_scrub_req;
    for (int r = 0; r < NumReq; r++) begin
      room[r] = (!uses_rd[r] || (sched_arb_rd_free != '0)) &&
          (!uses_wr[r] || (sched_arb_wr_free != '0));
    end
  end

  // Reference waits and aged flags
  // A new age limit applies from the cycle after it reaches the arbiter, as it
  // does for the arbiter's registered flags, so the turns agree through a change.
  logic [NumReq-1:0][AgeW:0] wait_q;
  logic [NumReq-1:0]         aged;
  logic [  AgeW-1:0]         age_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_limit_q <= '0;
    else age_limit_q <= cfg.arb_age_limit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= '0;
    else begin
      for (int r = 0; r < NumReq; r++) begin
        if (!valid_all[r] || ready_all[r]) wait_q[r] <= '0;
        else if (!wait_q[r][AgeW]) wait_q[r] <= wait_q[r] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      aged[r] = (age_limit_q != '0) && (wait_q[r] >= {1'b0, age_limit_q});
    end
  end

  // Reference turn: the first aged head after the last head whose turn ended,
  // searched in round-robin order. A turn ends only when its head is granted.
  // Until then, capped or not, other heads may enter a queue it needs only while
  // two entries are free there. A scrub request that is withdrawn while aged
  // keeps the turn for that cycle, as its aged flag does.
  logic [  NumReq-1:0] turn_start_q;
  logic [  NumReq-1:0] turn;
  logic [NumPorts-1:0] turn_port;
  logic [  NumReq-1:0] eligible;
  logic                turn_ended;
  logic                keep_rd;
  logic                keep_wr;

  always_comb begin
    int unsigned start;
    turn  = '0;
    start = 0;
    for (int r = 0; r < NumReq; r++) if (turn_start_q[r]) start = r;
    for (int k = NumReq - 1; k >= 0; k--) begin
      int unsigned r;
      r = (start + k) % NumReq;
      if (aged[r]) turn = NumReq'(1) << r;
    end
    for (int p = 0; p < NumPorts; p++) turn_port[p] = turn[2*p] || turn[2*p+1];
    keep_rd = (turn & uses_rd) != '0;
    keep_wr = (turn & uses_wr) != '0;
    for (int r = 0; r < NumReq; r++) begin
      int unsigned rd_need;
      int unsigned wr_need;
      rd_need = (keep_rd && !turn[r]) ? 2 : 1;
      wr_need = (keep_wr && !turn[r]) ? 2 : 1;
      eligible[r] = valid_all[r] && !capped_all[r] &&
          (!uses_rd[r] || (int'(sched_arb_rd_free) >= rd_need)) &&
          (!uses_wr[r] || (int'(sched_arb_wr_free) >= wr_need));
    end
    turn_ended = (ready_all & turn) != '0;
  end

  // The search starts at head 0 after reset, and after a turn at the head after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_start_q <= NumReq'(1);
    else if (turn_ended) turn_start_q <= {turn[NumReq-2:0], turn[NumReq-1]};
  end

  // One pop per cycle, only of a head that may go
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ready_all));
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (ready_all & ~eligible) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible != '0) |-> (ready_all != '0));
  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_arb_rd_free <= (QueueIdxW + 1)'(QueueDepth)) &&
      (sched_arb_wr_free <= (QueueIdxW + 1)'(QueueDepth)));

  // The grant is what reaches the queue a cycle later, with the mapped address
  cmb_map_addr_t granted_addr;
  logic [BgW-1:0] granted_bg_q;
  logic [BaW-1:0] granted_ba_q;
  logic [RowW-1:0] granted_row_q;
  logic [ColLineW-1:0] granted_col_q;
  logic unused_addr;
  cmb_port_req_t granted_req_q;
  cmb_port_req_t inserted_fields;

  cmb_addr_map u_reference_map (
      .cfg           (cfg),
      .split_map_line(granted_req.line),
      .map_split_addr(granted_addr)
  );

  always_ff @(posedge clk) begin
    granted_bg_q  <= granted_addr.bg;
    granted_ba_q  <= granted_addr.ba;
    granted_row_q <= granted_addr.row;
    granted_col_q <= granted_addr.col;
    granted_req_q <= granted_req;
  end

  // The port routed the line by these already
  assign unused_addr = ^{granted_addr.ch, granted_addr.sc, granted_addr.out_of_range};

  // The bank the timing engine reads in the grant cycle is the mapped one, so
  // the arbiter's bank masks are complete before any grant
  a_timing_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_timing_ins_valid_s1 == (ready_all != '0)) &&
      ((ready_all == '0) || (arb_timing_ins_bank_s1 == {granted_addr.bg, granted_addr.ba})));

  a_insert_valid :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (arb_sched_ins_valid_s2 == $past(
      ready_all != '0
  )));

  always_comb begin
    inserted_fields            = '0;
    inserted_fields.port       = arb_sched_ins_req_s2.port;
    inserted_fields.write      = arb_sched_ins_req_s2.write;
    inserted_fields.partial    = arb_sched_ins_req_s2.partial;
    inserted_fields.scrub      = arb_sched_ins_req_s2.scrub;
    inserted_fields.wbuf       = arb_sched_ins_req_s2.wbuf;
    inserted_fields.strobe_idx = arb_sched_ins_req_s2.strobe_idx;
    inserted_fields.rslot      = arb_sched_ins_req_s2.rslot;
    inserted_fields.qos        = arb_sched_ins_req_s2.qos;
    inserted_fields.line       = granted_req_q.line;
  end

  a_insert_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ready_all != '0) |=> (inserted_fields == granted_req_q) &&
      (arb_sched_ins_req_s2.bg == granted_bg_q) && (arb_sched_ins_req_s2.ba == granted_ba_q) &&
      (arb_sched_ins_req_s2.row == granted_row_q) && (arb_sched_ins_req_s2.col == granted_col_q));

  // Priority: aged first, then QoS, among the heads that may go
  for (genvar r = 0; r < NumReq; r++) begin : g_req
    a_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) ready_all[r] |-> valid_all[r]);

    for (genvar j = 0; j < NumReq; j++) begin : g_other
      if (j != r) begin : g_pair
        a_aged_first :
        assert property (@(posedge clk) disable iff (!rst_n)
            (ready_all[r] && eligible[j] && aged[j]) |-> aged[r]);
        a_qos_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            (ready_all[r] && eligible[j] && !aged[r] && !aged[j]) |->
            (qos_all[j] <= qos_all[r]));
      end
    end
  end

  // The turn goes to its head as soon as the head has room, and no other head
  // takes the last free entry of a queue it needs
  a_turn_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((turn & room & valid_all & ~capped_all) != '0) |-> (ready_all == turn));
  a_turn_unpassed_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (keep_rd && (ready_all & ~turn & uses_rd) != '0) |-> (sched_arb_rd_free > 1));
  a_turn_unpassed_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      (keep_wr && (ready_all & ~turn & uses_wr) != '0) |-> (sched_arb_wr_free > 1));

  // The cap unit is told the port of the head with the turn, and none for the
  // scrubber's turn
  a_cap_turn :
  assert property (@(posedge clk) disable iff (!rst_n) arb_cap_turn == turn_port);

  // An aged head has the turn after at most 2 x NumPorts other turns ended,
  // whatever the caps
  logic [NumReq-1:0][$clog2(NumReq+1)-1:0] turns_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turns_passed_q <= '0;
    else begin
      for (int r = 0; r < NumReq; r++) begin
        if (!aged[r] || !valid_all[r] || ready_all[r] || turn[r]) begin
          turns_passed_q[r] <= '0;
        end else if (turn_ended) turns_passed_q[r] <= turns_passed_q[r] + 1'b1;
      end
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_bound
    a_turn_bound :
    assert property (@(posedge clk) disable iff (!rst_n) turns_passed_q[r] < ($clog2(
        NumReq + 1
    ))'(NumReq));
  end

  // Heads that may go on an equal level, where the round-robin order decides
  logic [NumReq-1:0][NumReq-1:0] tied;
  logic [NumPorts:0]             port_won;

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      for (int j = 0; j < NumReq; j++) begin
        tied[r][j] = eligible[r] && eligible[j] && !turn[r] && !turn[j] &&
            (aged[r] == aged[j]) && (aged[r] || (qos_all[r] == qos_all[j]));
      end
    end
    for (int p = 0; p < NumPorts; p++) port_won[p] = arb_port_rd_ready[p] || arb_port_wr_ready[p];
    port_won[NumPorts] = arb_dp_scrub_ready;
  end

  // The two heads of a port take turns on an equal level, the direction that
  // did not have the port's last grant here first
  logic [NumPorts-1:0] last_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_write_q <= '1;
    else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (port_won[p]) last_write_q[p] <= arb_port_wr_ready[p];
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_heads
    a_heads_alternate :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tied[2*p][2*p+1] && port_won[p]) |-> (arb_port_rd_ready[p] == last_write_q[p]));
  end

  // Heads of different ports on an equal level go round-robin over the ports,
  // the scrubber counted as the port after the last one. The ports after the
  // last winner's port come first, and port 0 after reset.
  localparam int unsigned NumSources = NumPorts + 1;
  localparam int unsigned RankW = $clog2(NumSources);

  logic [NumSources-1:0]            first_port_q;
  logic [NumSources-1:0][RankW-1:0] port_rank;

  always_comb begin
    int unsigned first;
    first = 0;
    for (int q = 0; q < NumSources; q++) if (first_port_q[q]) first = q;
    for (int q = 0; q < NumSources; q++) begin
      port_rank[q] = RankW'((q + NumSources - first) % NumSources);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_port_q <= NumSources'(1);
    else if (port_won != '0) begin
      first_port_q <= {port_won[NumSources-2:0], port_won[NumSources-1]};
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_tie
    for (genvar j = 0; j < NumReq; j++) begin : g_other
      if ((r / 2) != (j / 2)) begin : g_pair
        a_port_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            (tied[r][j] && ready_all[r]) |-> (port_rank[r/2] < port_rank[j/2]));
      end
    end
  end

  // Capped ports are never granted, and a port's heads carry its own index
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_capped :
    assert property (@(posedge clk) disable iff (!rst_n)
        cap_arb_capped[p] |-> !arb_port_rd_ready[p] && !arb_port_wr_ready[p]);
    a_port_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        (arb_port_rd_ready[p] -> (port_arb_rd_req[p].port == PortW'(p))) &&
        (arb_port_wr_ready[p] -> (port_arb_wr_req[p].port == PortW'(p))));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind cmb_port_arb cmb_port_arb_chk #(
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth)
) u_port_arb_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg                    (cfg),
    .port_arb_rd_req        (port_arb_rd_req),
    .port_arb_rd_valid      (port_arb_rd_valid),
    .arb_port_rd_ready      (arb_port_rd_ready),
    .port_arb_wr_req        (port_arb_wr_req),
    .port_arb_wr_valid      (port_arb_wr_valid),
    .arb_port_wr_ready      (arb_port_wr_ready),
    .cap_arb_capped         (cap_arb_capped),
    .arb_cap_turn           (arb_cap_turn),
    .dp_arb_scrub_req       (dp_arb_scrub_req),
    .dp_arb_scrub_valid     (dp_arb_scrub_valid),
    .arb_dp_scrub_ready     (arb_dp_scrub_ready),
    .sched_arb_rd_free      (sched_arb_rd_free),
    .sched_arb_wr_free      (sched_arb_wr_free),
    .arb_sched_ins_req_s2   (arb_sched_ins_req_s2),
    .arb_sched_ins_valid_s2 (arb_sched_ins_valid_s2),
    .arb_timing_ins_bank_s1 (arb_timing_ins_bank_s1),
    .arb_timing_ins_valid_s1(arb_timing_ins_valid_s1)
);
