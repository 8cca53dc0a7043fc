// Line address to subchannel, bank group, bank, row and column. Every mapped
// bit picks one line address bit by its select field (30 and 31 give zero),
// then the masked row bits are folded into the subchannel, bank group and bank
// bits. One mapper sits behind the arbiter of each subchannel and maps the
// granted request in the grant cycle.
module cmb_addr_map
  import cmb_pkg::*;
(
    // Only the map fields and the capacity of the shared configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmb_cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [LineAddrW-1:0] split_map_line,
    output cmb_map_addr_t                 map_split_addr
);

  // The select indexes the line address padded with zeros, so each mapped bit
  // is one multiplexer and select values 30 and 31 read a zero. A compare
  // chain over every select value gives the same function with about a third
  // more cells.
  function automatic logic select_bit(logic [LineAddrW-1:0] line, logic [MapSelW-1:0] sel);
    logic [2**MapSelW-1:0] padded;
    padded = '0;
    padded[LineAddrW-1:0] = line;
    return padded[sel];
  endfunction

  logic                ch;
  logic                sc;
  logic [     BgW-1:0] bg;
  logic [     BaW-1:0] ba;
  logic [    RowW-1:0] row;
  logic [ColLineW-1:0] col;

  // Bit selection
  always_comb begin
    ch = select_bit(split_map_line, cfg.map.ch_sel);
    sc = select_bit(split_map_line, cfg.map.sc_sel);
    for (int unsigned i = 0; i < BgW; i++) begin
      bg[i] = select_bit(split_map_line, cfg.map.bg_sel[i]);
    end
    for (int unsigned i = 0; i < BaW; i++) begin
      ba[i] = select_bit(split_map_line, cfg.map.ba_sel[i]);
    end
    for (int unsigned i = 0; i < RowW; i++) begin
      row[i] = select_bit(split_map_line, cfg.map.row_sel[i]);
    end
    for (int unsigned i = 0; i < ColLineW; i++) begin
      col[i] = select_bit(split_map_line, cfg.map.col_sel[i]);
    end
  end

  // Row hashing
  always_comb begin
    map_split_addr.ch = ch ^ (^(row & cfg.map.ch_xor));
    map_split_addr.sc = sc ^ (^(row & cfg.map.sc_xor));
    for (int unsigned i = 0; i < BgW; i++) begin
      map_split_addr.bg[i] = bg[i] ^ (^(row & cfg.map.bg_xor[i]));
    end
    for (int unsigned i = 0; i < BaW; i++) begin
      map_split_addr.ba[i] = ba[i] ^ (^(row & cfg.map.ba_xor[i]));
    end
    map_split_addr.row = row;
    map_split_addr.col = col;
    map_split_addr.out_of_range = {1'b0, split_map_line} >= cfg.capacity;
  end

endmodule
