// One AXI burst with its beat addresses, lanes and line pieces

class cmb_axi_burst;
  bit              write;
  int              port;
  bit [7:0]        id;
  longint unsigned addr;
  int              beats;
  int              size;
  int              burst;
  bit              lock;
  bit [3:0]        cache;
  bit [2:0]        prot;
  bit [3:0]        qos;

  bit [255:0]      wdata[];
  bit [31:0]       wstrb[];

  // Per beat
  longint unsigned beat_addr[];
  int              lo_lane[];
  int              hi_lane[];
  int              beat_piece[];

  // Line pieces: maximal runs of beats inside one line
  longint unsigned piece_line[$];
  int              piece_last_beat[$];

  // Write content per line request, later beats overriding earlier ones. A write run ends
  // where the line changes, and also where a WRAP of a line or more wraps, because the two
  // runs of a 64-byte WRAP that starts inside a line are two requests to that line.
  longint unsigned wline[$];
  bit [63:0]       wline_mask[$];
  bit [511:0]      wline_data[$];

  // Progress
  longint          addr_time = -1;
  longint          b_time = -1;
  int              w_sent = 0;
  int              r_seen = 0;
  int unsigned     seq;
  longint          first_r_time = -1;

  function void compute();
    longint unsigned bytes;
    longint unsigned total;
    longint unsigned aligned;
    longint unsigned wrap_lo;
    longint unsigned wrap_hi;
    bytes = 64'd1 << size;
    total = bytes * longint'(beats);
    aligned = addr & ~(bytes - 1);
    wrap_lo = (addr / total) * total;
    wrap_hi = wrap_lo + total;
    beat_addr = new[beats];
    lo_lane = new[beats];
    hi_lane = new[beats];
    beat_piece = new[beats];
    piece_line.delete();
    piece_last_beat.delete();
    for (int n = 0; n < beats; n++) begin
      longint unsigned a;
      longint unsigned line;
      if (burst == BURST_FIXED || n == 0) a = addr;
      else if (burst == BURST_WRAP) begin
        a = addr + longint'(n) * bytes;
        if (a >= wrap_hi) a -= total;
      end else a = aligned + longint'(n) * bytes;
      a &= tb_addr_mask;
      beat_addr[n] = a;
      lo_lane[n] = int'(a % 32);
      hi_lane[n] = int'((a & ~(bytes - 1)) % 32 + bytes - 1);
      line = a >> 6;
      if (piece_line.size() == 0 || piece_line[$] != line) begin
        piece_line.push_back(line);
        piece_last_beat.push_back(n);
      end else piece_last_beat[$] = n;
      beat_piece[n] = piece_line.size() - 1;
    end
  endfunction

  function void fill_write_lines();
    longint unsigned total;
    int index[int];
    int run;
    total = (64'd1 << size) * longint'(beats);
    wline.delete();
    wline_mask.delete();
    wline_data.delete();
    run = 0;
    for (int n = 0; n < beats; n++) begin
      longint unsigned base;
      base = beat_addr[n] & ~64'd31;

      // Run boundary
      if (n > 0) begin
        if (beat_piece[n] != beat_piece[n-1]) run++;
        else if (burst == BURST_WRAP && total >= 64 && beat_addr[n] < beat_addr[n-1]) run++;
      end

      for (int l = lo_lane[n]; l <= hi_lane[n]; l++) begin
        int off;
        int k;
        if (!wstrb[n][l]) continue;
        off = int'((base + longint'(l)) % 64);
        if (!index.exists(run)) begin
          index[run] = wline.size();
          wline.push_back(beat_addr[n] >> 6);
          wline_mask.push_back('0);
          wline_data.push_back('0);
        end
        k = index[run];
        wline_mask[k][off] = 1'b1;
        wline_data[k][8*off+:8] = wdata[n][8*l+:8];
      end
    end
  endfunction

  function string describe();
    return $sformatf("%s p%0d id %0d addr 0x%0h len %0d size %0d burst %0d", write ? "WR" : "RD",
                     port, id, addr, beats, 1 << size, burst);
  endfunction
endclass
