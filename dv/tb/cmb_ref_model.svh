// Transaction-level memory: per-line write history checked with the per-byte ordering rule

class cmb_write_rec;
  int unsigned seq;
  int          port;
  longint      aw_time;
  longint      b_time = -1;
  bit          undef;
  cmb_axi_burst burst;
  // Line requests whose data a bad line dropped
  bit          dropped[int];
endclass

class cmb_frag;
  cmb_write_rec w;
  bit [63:0]    mask;
  bit [511:0]   data;
endclass

class cmb_ref_model;
  longint unsigned capacity;

  // Initial contents read as zero (the DIMM returns a zero word for a line never written)
  bit init_zero = 1'b1;

  cmb_frag hist[longint unsigned][$];
  cmb_write_rec writes_by_seq[int unsigned];
  bit line_bad[longint unsigned];
  // Lines that a reset may have cut a write short on. The whole line is then undefined in the
  // DRAM, check symbols included, so it may read as uncorrectable until a full write. Only a
  // read whose AR comes after that write's B is sure to see it, so the B time is kept.
  bit line_cut[longint unsigned];
  longint line_cut_cleared[longint unsigned];

  // Completed writes waiting until no open read can still see what they supersede
  cmb_write_rec prune_q[$];
  int unsigned next_seq = 1;

  function new(longint unsigned capacity);
    this.capacity = capacity;
  endfunction

  function bit in_range(longint unsigned line);
    return line < capacity;
  endfunction

  // w2 is ordered after w1
  static function bit after(cmb_write_rec w2, cmb_write_rec w1);
    if (w1.b_time >= 0 && w2.aw_time > w1.b_time) return 1'b1;
    return w2.port == w1.port && w2.aw_time > w1.aw_time;
  endfunction

  function cmb_write_rec add_write(cmb_axi_burst b, longint now);
    cmb_write_rec w;
    w = new();
    w.seq = next_seq++;
    w.port = b.port;
    w.aw_time = now;
    w.burst = b;
    writes_by_seq[w.seq] = w;
    // Each line request on its own: a full one replaces a bad line, a partial one is merged
    // with a bad read, so its data is dropped and the line stays bad
    foreach (b.wline[k]) begin
      cmb_frag f;
      longint unsigned line;
      line = b.wline[k];
      if (!in_range(line)) continue;
      if (line_bad.exists(line)) begin
        if (b.wline_mask[k] != '1) begin
          w.dropped[k] = 1'b1;
          continue;
        end
        line_bad.delete(line);
      end
      f = new();
      f.w = w;
      f.mask = b.wline_mask[k];
      f.data = b.wline_data[k];
      hist[line].push_back(f);
    end
    return w;
  endfunction

  function void complete_write(cmb_write_rec w, longint now);
    w.b_time = now;
    foreach (w.burst.wline[k]) begin
      longint unsigned line;
      line = w.burst.wline[k];
      if (w.burst.wline_mask[k] == '1 && line_cut.exists(line) && !line_cut_cleared.exists(line))
        line_cut_cleared[line] = now;
    end
    prune_q.push_back(w);
  endfunction

  // Bytes of writes that were still draining at a reset become undefined
  function void reset_loss(longint durable_before, longint now);
    foreach (hist[line]) begin
      foreach (hist[line][k]) begin
        cmb_frag f;
        f = hist[line][k];
        if (f.w.aw_time > durable_before && !f.w.undef) begin
          cmb_write_rec u;
          cmb_frag g;
          line_cut[line] = 1'b1;
          line_cut_cleared.delete(line);
          u = new();
          u.seq = next_seq++;
          u.port = -1;
          u.aw_time = now;
          u.b_time = now;
          u.undef = 1'b1;
          g = new();
          g.w = u;
          g.mask = f.mask;
          g.data = '0;
          hist[line].push_back(g);
        end
      end
    end
    foreach (writes_by_seq[s]) if (writes_by_seq[s].b_time < 0) writes_by_seq[s].b_time = now;
  endfunction

  function bit superseded(longint unsigned line, int off, cmb_frag f, longint ar_time);
    foreach (hist[line][k]) begin
      cmb_frag g;
      g = hist[line][k];
      if (g == f || !g.mask[off]) continue;
      if (g.w.b_time >= 0 && g.w.b_time < ar_time && after(g.w, f.w)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The byte value may be returned by a read with this AR time, seen at beat time now
  function bit byte_ok(longint unsigned line, int off, byte unsigned value, longint ar_time,
                       longint now);
    bit init_gone;
    if (!hist.exists(line)) return init_zero ? value == 0 : 1'b1;
    init_gone = 1'b0;
    foreach (hist[line][k]) begin
      cmb_frag f;
      f = hist[line][k];
      if (!f.mask[off]) continue;
      if (f.w.b_time >= 0 && f.w.b_time < ar_time) init_gone = 1'b1;
      if (f.w.aw_time > now) continue;
      if (!f.w.undef && f.data[8*off+:8] != value) continue;
      if (!superseded(line, off, f, ar_time)) return 1'b1;
    end
    if (!init_gone && (!init_zero || value == 0)) return 1'b1;
    return 1'b0;
  endfunction

  function string byte_choices(longint unsigned line, int off, longint ar_time, longint now);
    string s;
    string value;
    string note;
    bit init_gone;
    s = "";
    init_gone = 1'b0;
    if (hist.exists(line))
      foreach (hist[line][k]) begin
        cmb_frag f;
        f = hist[line][k];
        if (!f.mask[off]) continue;
        if (f.w.b_time >= 0 && f.w.b_time < ar_time) init_gone = 1'b1;
        value = f.w.undef ? "any" : $sformatf("%02h", f.data[8*off+:8]);
        note = (f.w.aw_time > now || superseded(line, off, f, ar_time)) ? " excluded" : "";
        s = {s, $sformatf(" [w%0d p%0d aw %0d b %0d %s%s]", f.w.seq, f.w.port, f.w.aw_time,
                          f.w.b_time, value, note)};
      end
    if (!init_gone) s = {s, init_zero ? " [initial 00]" : " [initial any]"};
    return s;
  endfunction

  // Some byte of the line is undefined after a reset, for a read with this AR time
  function bit line_has_undef(longint unsigned line, longint ar_time);
    if (line_cut.exists(line)
        && !(line_cut_cleared.exists(line) && line_cut_cleared[line] < ar_time))
      return 1'b1;
    if (!hist.exists(line)) return 1'b0;
    foreach (hist[line][k]) if (hist[line][k].w.undef) return 1'b1;
    return 1'b0;
  endfunction

  // Drop history that no open or future read can return
  function void prune(longint oldest_open_ar);
    while (prune_q.size() > 0 && prune_q[0].b_time < oldest_open_ar) begin
      cmb_write_rec w;
      w = prune_q.pop_front();
      foreach (w.burst.wline[k]) begin
        longint unsigned line;
        bit [63:0] covered;
        line = w.burst.wline[k];
        if (!hist.exists(line) || w.dropped.exists(k)) continue;
        covered = w.burst.wline_mask[k];
        for (int j = hist[line].size() - 1; j >= 0; j--) begin
          cmb_frag f;
          f = hist[line][j];
          if (f.w == w || !after(w, f.w)) continue;
          f.mask &= ~covered;
          if (f.mask == 0) hist[line].delete(j);
        end
      end
      writes_by_seq.delete(w.seq);
    end
  endfunction
endclass
