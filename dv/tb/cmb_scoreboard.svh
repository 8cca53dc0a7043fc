// Checks every response at the AXI ports against the reference model

class cmb_scoreboard;
  cmb_tb_cfg    cfg;
  cmb_ref_model mem;

  int unsigned  errors = 0;
  int unsigned  max_reports = 30;

  // Open requests per port
  cmb_axi_burst rd_open[int][$];  // key port * 256 + id, AR order
  cmb_axi_burst wr_open[MaxPorts][$];  // AW order
  cmb_write_rec wr_rec[MaxPorts][$];
  cmb_axi_burst r_in_line[MaxPorts];
  cmb_axi_burst rd_by_seq[int unsigned];
  int unsigned  ar_seq = 0;

  // Forced read outcome per subchannel (a failed device the code cannot correct)
  bit           sc_slverr[MaxSc];

  // Counts
  int unsigned  n_rd_bursts = 0;
  int unsigned  n_wr_bursts = 0;
  int unsigned  n_r_beats = 0;
  int unsigned  n_slverr_lines = 0;
  int unsigned  n_bad_lines_expected = 0;  // line reads the reference model answers SLVERR
  int unsigned  n_decerr_lines = 0;
  int unsigned  n_decerr_b = 0;
  longint       last_r_time[MaxPorts];
  longint       last_handshake = -1;  // any AW, W, B, AR or R handshake
  longint       last_response  = -1;  // any B or R handshake
  int unsigned  b_count[MaxPorts];
  int unsigned  rd_done[MaxPorts];
  longint       lat_first_r[$];

  function new(cmb_tb_cfg cfg);
    this.cfg = cfg;
    mem = new(cfg.capacity);
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_reports) $display("[%0t] SB ERROR: %s", $time, msg);
    if (errors == max_reports) $display("[%0t] SB: further errors counted only", $time);
  endfunction

  function int open_reads();
    int n;
    n = 0;
    foreach (rd_open[k]) n += rd_open[k].size();
    return n;
  endfunction

  function int open_writes();
    int n;
    n = 0;
    foreach (wr_open[p]) n += wr_open[p].size();
    return n;
  endfunction

  function int open_port(int p);
    int n;
    n = wr_open[p].size();
    foreach (rd_open[k]) if (k / 256 == p) n += rd_open[k].size();
    return n;
  endfunction

  // Handshake events from the masters
  function void aw_done(cmb_axi_burst b, longint now);
    b.addr_time = now;
    last_handshake = now;
    wr_open[b.port].push_back(b);
    wr_rec[b.port].push_back(mem.add_write(b, now));
    n_wr_bursts++;
  endfunction

  function void w_done(cmb_axi_burst b, longint now);
    b.w_sent++;
    last_handshake = now;
  endfunction

  function void ar_done(cmb_axi_burst b, longint now);
    b.addr_time = now;
    last_handshake = now;
    b.seq = ar_seq++;
    rd_open[b.port*256+b.id].push_back(b);
    rd_by_seq[b.seq] = b;
    n_rd_bursts++;
  endfunction

  function void b_seen(int p, bit [7:0] id, bit [1:0] resp, longint now);
    cmb_axi_burst b;
    cmb_write_rec w;
    bit [1:0] expect_resp;
    last_handshake = now;
    last_response  = now;
    if (wr_open[p].size() == 0) begin
      error($sformatf("p%0d B id %0d with no open write", p, id));
      return;
    end
    b = wr_open[p].pop_front();
    w = wr_rec[p].pop_front();
    if (b.id != id) error($sformatf("p%0d B id %0d, expected %0d (%s)", p, id, b.id, b.describe()));
    if (b.w_sent != b.beats)
      error($sformatf("p%0d B before the last W beat (%0d of %0d sent) of %s", p, b.w_sent,
                      b.beats, b.describe()));
    expect_resp = RESP_OKAY;
    foreach (b.piece_line[k]) if (!mem.in_range(b.piece_line[k])) expect_resp = RESP_DECERR;
    if (resp != expect_resp)
      error($sformatf("p%0d BRESP %0d, expected %0d for %s", p, resp, expect_resp, b.describe()));
    if (resp == RESP_DECERR) n_decerr_b++;
    b.b_time = now;
    b_count[p]++;
    mem.complete_write(w, now);
  endfunction

  function void r_seen(int p, bit [7:0] id, bit [255:0] data, bit [1:0] resp, bit last,
                       longint now);
    cmb_axi_burst b;
    int n;
    int piece;
    longint unsigned line;
    bit [1:0] expect_resp;
    bit any_resp;
    cmb_dram_addr_t da;
    int key;
    key = p * 256 + id;
    last_handshake = now;
    last_response  = now;
    if (!rd_open.exists(key) || rd_open[key].size() == 0) begin
      error($sformatf("p%0d R id %0d with no open read", p, id));
      return;
    end
    b = rd_open[key][0];
    if (r_in_line[p] != null && r_in_line[p] != b)
      error($sformatf("p%0d R id %0d inside a line of %s", p, id, r_in_line[p].describe()));
    n = b.r_seen;
    if (n == 0) begin
      b.first_r_time = now;
      lat_first_r.push_back(now - b.addr_time);
    end
    piece = b.beat_piece[n];
    line = b.piece_line[piece];
    n_r_beats++;

    // Response of the line
    any_resp = 1'b0;
    if (!mem.in_range(line)) expect_resp = RESP_DECERR;
    else begin
      da = cfg.map_line(line);
      if (mem.line_bad.exists(line) || sc_slverr[da.sc]) expect_resp = RESP_SLVERR;
      else expect_resp = RESP_OKAY;
      any_resp = mem.line_has_undef(line, b.addr_time);
    end
    if (resp != expect_resp && !(any_resp && resp == RESP_SLVERR))
      error($sformatf("p%0d RRESP %0d, expected %0d, beat %0d line 0x%0h of %s", p, resp,
                      expect_resp, n, line, b.describe()));
    if (n == b.piece_last_beat[piece]) begin
      if (expect_resp == RESP_SLVERR) n_bad_lines_expected++;
      if (resp == RESP_SLVERR) n_slverr_lines++;
      if (resp == RESP_DECERR) n_decerr_lines++;
    end

    // Data by byte
    if (resp == RESP_OKAY || resp == RESP_DECERR) begin
      longint unsigned base;
      int bad;
      base = b.beat_addr[n] & ~64'd31;
      bad = 0;
      for (int l = b.lo_lane[n]; l <= b.hi_lane[n]; l++) begin
        longint unsigned byte_addr;
        int off;
        byte unsigned v;
        bit ok;
        byte_addr = base + longint'(l);
        off = int'(byte_addr % 64);
        v = data[8*l+:8];
        if (resp == RESP_DECERR) ok = (v == 0);
        else ok = mem.byte_ok(byte_addr >> 6, off, v, b.addr_time, now);
        if (!ok) begin
          bad++;
          if (bad <= 2)
            error($sformatf(
                  "p%0d R data byte 0x%0h = %02h not allowed (beat %0d of %s, AR %0d):%s", p,
                  byte_addr, v, n, b.describe(), b.addr_time,
                  resp == RESP_DECERR ? " [zero]" : mem.byte_choices(
                      byte_addr >> 6, off, b.addr_time, now
                  )));
        end
      end
    end

    if (last != (n == b.beats - 1))
      error($sformatf("p%0d RLAST %0d on beat %0d of %s", p, last, n, b.describe()));
    b.r_seen++;
    r_in_line[p] = (n + 1 < b.beats && b.beat_piece[n+1] == piece) ? b : null;
    if (b.r_seen == b.beats) begin
      void'(rd_open[key].pop_front());
      rd_by_seq.delete(b.seq);
      rd_done[p]++;
    end
    last_r_time[p] = now;
  endfunction

  function void housekeeping(longint now);
    int unsigned s;
    longint oldest;
    oldest = now;
    if (rd_by_seq.first(s)) if (rd_by_seq[s].addr_time < oldest) oldest = rd_by_seq[s].addr_time;
    mem.prune(oldest);
  endfunction

  // Controller reset: open requests are abandoned, undrained writes become undefined
  function void controller_reset(longint durable_before, longint now);
    foreach (rd_open[k]) rd_open[k].delete();
    foreach (wr_open[p]) wr_open[p].delete();
    foreach (wr_rec[p]) wr_rec[p].delete();
    foreach (r_in_line[p]) r_in_line[p] = null;
    rd_by_seq.delete();
    mem.reset_loss(durable_before, now);
    mem.prune_q.delete();
  endfunction

  function void final_check();
    if (open_reads() != 0) error($sformatf("%0d read bursts never answered", open_reads()));
    if (open_writes() != 0) error($sformatf("%0d write bursts never answered", open_writes()));
    foreach (rd_open[k])
    if (rd_open[k].size() > 0) error($sformatf("open: %s", rd_open[k][0].describe()));
    foreach (wr_open[p]) if (wr_open[p].size() > 0) error($sformatf("open: %s", wr_open[p][0].describe()));
  endfunction
endclass
