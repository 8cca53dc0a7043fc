// AXI4 master for one port: random bursts, valid gaps and response backpressure

class cmb_axi_master;
  virtual cmb_axi_if vif;
  int                port;
  cmb_scoreboard     sb;
  cmb_tb_cfg         cfg;
  cmb_rng            rng;

  // Stimulus knobs (percent)
  int unsigned       aw_gap_pct = 0;
  // AxQOS of every new burst when set, a random value per burst otherwise
  int                qos_fixed = -1;
  int unsigned       w_gap_pct = 0;
  int unsigned       ar_gap_pct = 0;
  int unsigned       bready_pct = 100;
  int unsigned       rready_pct = 100;

  // Random burst shape
  int unsigned       pct_incr = 60;
  int unsigned       pct_wrap = 20;  // the rest is FIXED
  int unsigned       pct_full_size = 60;
  int unsigned       pct_long = 10;  // INCR of more than 16 beats
  int unsigned       pct_partial_strb = 25;
  int unsigned       pct_oor = 0;
  int unsigned       id_count = 8;
  longint unsigned   addr_lo = 0;
  longint unsigned   addr_hi = 64'h10_0000;  // exclusive
  longint unsigned   hot_line[$];
  int unsigned       pct_hot = 0;

  cmb_axi_burst      aw_q[$];
  cmb_axi_burst      ar_q[$];
  cmb_axi_burst      w_q[$];
  cmb_axi_burst      aw_cur;
  cmb_axi_burst      ar_cur;
  bit                w_active;
  bit                in_reset;
  bit                trace;

  // Port signals as they stand before the clock edge
  bit                s_awvalid;
  bit                s_awready;
  bit                s_wvalid;
  bit                s_wready;
  bit                s_bvalid;
  bit                s_bready;
  bit [7:0]          s_bid;
  bit [1:0]          s_bresp;
  bit                s_arvalid;
  bit                s_arready;
  bit                s_rvalid;
  bit                s_rready;
  bit [7:0]          s_rid;
  bit [255:0]        s_rdata;
  bit [1:0]          s_rresp;
  bit                s_rlast;

  // First handshake cycles, for the traffic-enable check
  longint            first_aw = -1;
  longint            first_ar = -1;

  function new(virtual cmb_axi_if vif, int port, cmb_scoreboard sb, cmb_tb_cfg cfg);
    this.vif = vif;
    this.port = port;
    this.sb = sb;
    this.cfg = cfg;
    rng = new(16 + port);
    trace = $test$plusargs("AXITRACE");
    drive_idle();
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
    vif.awid <= '0;
    vif.awaddr <= '0;
    vif.awlen <= '0;
    vif.awsize <= '0;
    vif.awburst <= '0;
    vif.awlock <= '0;
    vif.awcache <= '0;
    vif.awprot <= '0;
    vif.awqos <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.wlast <= '0;
    vif.arid <= '0;
    vif.araddr <= '0;
    vif.arlen <= '0;
    vif.arsize <= '0;
    vif.arburst <= '0;
    vif.arlock <= '0;
    vif.arcache <= '0;
    vif.arprot <= '0;
    vif.arqos <= '0;
  endfunction

  function bit idle();
    return aw_q.size() == 0 && ar_q.size() == 0 && w_q.size() == 0 && aw_cur == null
        && ar_cur == null && sb.open_port(port) == 0;
  endfunction

  // Abandon everything at a controller reset
  function void flush();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    aw_cur = null;
    ar_cur = null;
    w_active = 1'b0;
  endfunction

  function void push(cmb_axi_burst b);
    b.port = port;
    b.compute();
    if (b.write) begin
      if (b.wdata.size() != b.beats) fill_data(b, 0);
      b.fill_write_lines();
      aw_q.push_back(b);
      w_q.push_back(b);
    end else ar_q.push_back(b);
  endfunction

  // Burst builders
  function cmb_axi_burst make(bit write, longint unsigned addr, int beats, int size, int burst,
                              bit [7:0] id);
    cmb_axi_burst b;
    b = new();
    b.write = write;
    b.addr = addr;
    b.beats = beats;
    b.size = size;
    b.burst = burst;
    b.id = id;
    b.qos = 4'(rng.range(15));
    if (qos_fixed >= 0) b.qos = 4'(qos_fixed);
    b.cache = 4'(rng.range(15));
    b.prot = 3'(rng.range(7));
    b.lock = (rng.range(99) < 3);
    return b;
  endfunction

  // Random payload; strobes full on the beat's lanes, or a random subset of them
  function void fill_data(cmb_axi_burst b, int unsigned partial_pct);
    b.wdata = new[b.beats];
    b.wstrb = new[b.beats];
    for (int n = 0; n < b.beats; n++) begin
      bit [31:0] lanes;
      for (int k = 0; k < 8; k++) b.wdata[n][32*k+:32] = rng.next();
      lanes = '0;
      for (int l = b.lo_lane[n]; l <= b.hi_lane[n]; l++) lanes[l] = 1'b1;
      if (rng.range(99) < partial_pct) lanes &= rng.next();
      b.wstrb[n] = lanes;
    end
  endfunction

  function longint unsigned random_addr();
    longint unsigned a;
    if (pct_hot != 0 && hot_line.size() > 0 && rng.range(99) < pct_hot) begin
      a = hot_line[rng.range(hot_line.size()-1)] << 6;
      return a + longint'(rng.range(63));
    end
    a = {rng.next(), rng.next()};
    return addr_lo + a % (addr_hi - addr_lo);
  endfunction

  function cmb_axi_burst random_burst(bit write);
    cmb_axi_burst b;
    int kind;
    int size;
    int beats;
    longint unsigned addr;
    int r;
    r = rng.range(99);
    kind = (r < pct_incr) ? BURST_INCR : (r < pct_incr + pct_wrap) ? BURST_WRAP : BURST_FIXED;
    size = (rng.range(99) < pct_full_size) ? 5 : rng.range(4);
    case (kind)
      BURST_WRAP: beats = 2 << rng.range(3);
      BURST_FIXED: beats = 1 + rng.range(15);
      default: beats = (rng.range(99) < pct_long) ? 17 + rng.range(239) : 1 + rng.range(15);
    endcase
    // Reserved burst type 3 behaves as INCR
    if (kind == BURST_INCR && rng.range(99) < 5) kind = 3;
    if (rng.range(99) < pct_oor) begin
      // Just below, across or above the configured capacity
      longint unsigned cap_byte;
      cap_byte = cfg.capacity << 6;
      addr = cap_byte - 64'd512 + longint'(rng.range(1023));
      if (rng.range(3) == 0) addr = cap_byte + ({rng.next(), rng.next()} % 64'h1_0000_0000);
    end else addr = random_addr();
    if (kind == BURST_WRAP) addr &= ~((64'd1 << size) - 1);
    // Keep the burst inside the address space
    if (addr + (longint'(beats) << size) + 64 > tb_addr_mask) addr = addr_lo;
    b = make(write, addr, beats, size, kind, 8'(rng.range(id_count - 1)));
    b.port = port;
    b.compute();
    if (write) fill_data(b, pct_partial_strb);
    return b;
  endfunction

  // Taken after the drive settles, so it holds what the next clock edge sees.
  // A response held without its ready must keep its payload, and outputs are never X.
  function void sample();
    bit r_held;
    bit b_held;
    bit [7:0] r_id;
    bit [255:0] r_data;
    bit [1:0] r_resp;
    bit r_last;
    bit [7:0] b_id;
    bit [1:0] b_resp;
    r_held = s_rvalid && !s_rready && !in_reset;
    b_held = s_bvalid && !s_bready && !in_reset;
    r_id = s_rid;
    r_data = s_rdata;
    r_resp = s_rresp;
    r_last = s_rlast;
    b_id = s_bid;
    b_resp = s_bresp;
    if (!in_reset && ($isunknown(vif.awready) || $isunknown(vif.wready) || $isunknown(vif.arready)
        || $isunknown(vif.bvalid) || $isunknown(vif.rvalid)))
      sb.error($sformatf("p%0d handshake output unknown", port));
    if (!in_reset && vif.rvalid === 1'b1 && $isunknown({vif.rid, vif.rresp, vif.rlast}))
      sb.error($sformatf("p%0d R payload unknown", port));
    if (!in_reset && vif.bvalid === 1'b1 && $isunknown({vif.bid, vif.bresp}))
      sb.error($sformatf("p%0d B payload unknown", port));
    s_awvalid = vif.awvalid === 1'b1;
    s_awready = vif.awready === 1'b1;
    s_wvalid = vif.wvalid === 1'b1;
    s_wready = vif.wready === 1'b1;
    s_bvalid = vif.bvalid === 1'b1;
    s_bready = vif.bready === 1'b1;
    s_bid = vif.bid;
    s_bresp = vif.bresp;
    s_arvalid = vif.arvalid === 1'b1;
    s_arready = vif.arready === 1'b1;
    s_rvalid = vif.rvalid === 1'b1;
    s_rready = vif.rready === 1'b1;
    s_rid = vif.rid;
    s_rdata = vif.rdata;
    s_rresp = vif.rresp;
    s_rlast = vif.rlast;
    if (r_held && (!s_rvalid || s_rid != r_id || s_rdata != r_data || s_rresp != r_resp
        || s_rlast != r_last))
      sb.error($sformatf("p%0d R beat changed or dropped before RREADY", port));
    if (b_held && (!s_bvalid || s_bid != b_id || s_bresp != b_resp))
      sb.error($sformatf("p%0d B changed or dropped before BREADY", port));
  endfunction

  // Handshakes of the last clock edge, then the drive for the next one
  function void step(longint now, bit rst_active);
    if (rst_active) begin
      if (!in_reset) flush();
      in_reset = 1'b1;
      drive_idle();
      s_awvalid = 1'b0;
      s_wvalid = 1'b0;
      s_arvalid = 1'b0;
      s_bready = 1'b0;
      s_rready = 1'b0;
      return;
    end
    in_reset = 1'b0;
    if (trace)
      $display("[%0d] p%0d aw %b%b w %b%b b %b%b ar %b%b r %b%b", now, port, s_awvalid,
               s_awready, s_wvalid, s_wready, s_bvalid, s_bready, s_arvalid, s_arready, s_rvalid,
               s_rready);

    if (aw_cur != null && s_awvalid && s_awready) begin
      if (first_aw < 0) first_aw = now;
      sb.aw_done(aw_cur, now);
      aw_cur = null;
    end
    if (w_active && s_wvalid && s_wready) begin
      sb.w_done(w_q[0], now);
      if (w_q[0].w_sent == w_q[0].beats) void'(w_q.pop_front());
      w_active = 1'b0;
    end
    if (s_bvalid && s_bready) sb.b_seen(port, s_bid, s_bresp, now);
    if (ar_cur != null && s_arvalid && s_arready) begin
      if (first_ar < 0) first_ar = now;
      sb.ar_done(ar_cur, now);
      ar_cur = null;
    end
    if (s_rvalid && s_rready) sb.r_seen(port, s_rid, s_rdata, s_rresp, s_rlast, now);

    // AW
    if (aw_cur == null && aw_q.size() > 0 && rng.range(99) >= aw_gap_pct) begin
      aw_cur = aw_q.pop_front();
      vif.awid <= aw_cur.id;
      vif.awaddr <= aw_cur.addr[AxiAddrW-1:0];
      vif.awlen <= 8'(aw_cur.beats - 1);
      vif.awsize <= 3'(aw_cur.size);
      vif.awburst <= 2'(aw_cur.burst);
      vif.awlock <= aw_cur.lock;
      vif.awcache <= aw_cur.cache;
      vif.awprot <= aw_cur.prot;
      vif.awqos <= aw_cur.qos;
    end
    vif.awvalid <= (aw_cur != null);

    // W beats follow AW order and may run ahead of their AW
    if (!w_active && w_q.size() > 0 && rng.range(99) >= w_gap_pct) begin
      cmb_axi_burst b;
      b = w_q[0];
      w_active = 1'b1;
      vif.wdata <= b.wdata[b.w_sent];
      vif.wstrb <= b.wstrb[b.w_sent];
      vif.wlast <= (b.w_sent == b.beats - 1);
    end
    vif.wvalid <= w_active;

    // AR
    if (ar_cur == null && ar_q.size() > 0 && rng.range(99) >= ar_gap_pct) begin
      ar_cur = ar_q.pop_front();
      vif.arid <= ar_cur.id;
      vif.araddr <= ar_cur.addr[AxiAddrW-1:0];
      vif.arlen <= 8'(ar_cur.beats - 1);
      vif.arsize <= 3'(ar_cur.size);
      vif.arburst <= 2'(ar_cur.burst);
      vif.arlock <= ar_cur.lock;
      vif.arcache <= ar_cur.cache;
      vif.arprot <= ar_cur.prot;
      vif.arqos <= ar_cur.qos;
    end
    vif.arvalid <= (ar_cur != null);

    vif.bready <= (bready_pct >= 100) || (rng.range(99) < bready_pct);
    vif.rready <= (rready_pct >= 100) || (rng.range(99) < rready_pct);
  endfunction
endclass
