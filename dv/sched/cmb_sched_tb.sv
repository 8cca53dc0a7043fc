// Unit testbench of the subchannel scheduler with the timing engine and packer
module cmb_sched_tb;
  import cmb_pkg::*;

  parameter int unsigned QueueDepth = 32;
  parameter int unsigned ScIndex = 0;

  localparam int unsigned NumPorts = 4;
  localparam longint MaxCycles = 400000;
  localparam longint HangCycles = 5000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  cmb_cfg_t                             cfg;
  logic                                 cycle_parity;
  cmb_line_req_t                        arb_sched_ins_req_s2;
  logic                                 arb_sched_ins_valid_s2;
  logic            [  QueueIdxW:0]      sched_arb_rd_free;
  logic            [  QueueIdxW:0]      sched_arb_wr_free;
  cmb_bank_ready_t                      timing_sched_ready;
  cmb_open_row_t                        timing_sched_open_row;
  cmb_ref_req_t                         ref_sched_req;
  logic                                 init_sched_hold;
  cmb_slot_t                            init_sched_cmd;
  logic                                 sched_init_cmd_done;
  cmb_slot_t       [ NumPicks-1:0]      sched_pack_pick_s3;
  cmb_slot_t       [ NumPicks-1:0]      pack_timing_query_s3;
  logic            [ NumPicks-1:0][3:0] timing_pack_earliest_s3;
  cmb_issue_t      [ NumPicks-1:0]      pack_issue_s3;
  cmb_slot_vec_t                        phy_slot;
  cmb_rd_tag_t                          sched_dp_rd_tag;
  cmb_wr_issue_t                        sched_dp_wr_issue;
  logic                                 dp_sched_tag_full;
  logic            [MergeBufs-1:0]      dp_sched_mbuf_ready;
  logic            [MergeBufs-1:0]      dp_sched_mbuf_release;
  logic                                 sched_idle;

  cmb_sched #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth),
      .ScIndex   (ScIndex)
  ) u_sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .cycle_parity            (cycle_parity),
      .arb_sched_ins_req_s2    (arb_sched_ins_req_s2),
      .arb_sched_ins_valid_s2  (arb_sched_ins_valid_s2),
      .sched_arb_rd_free       (sched_arb_rd_free),
      .sched_arb_wr_free       (sched_arb_wr_free),
      .timing_sched_ready      (timing_sched_ready),
      .timing_sched_open_row   (timing_sched_open_row),
      .ref_sched_req           (ref_sched_req),
      .init_sched_hold         (init_sched_hold),
      .init_sched_cmd          (init_sched_cmd),
      .sched_init_cmd_done     (sched_init_cmd_done),
      .sched_pack_pick_s3      (sched_pack_pick_s3),
      .pack_issue_s3           (pack_issue_s3),
      .sched_dp_rd_tag         (sched_dp_rd_tag),
      .sched_dp_wr_issue       (sched_dp_wr_issue),
      .dp_sched_tag_full       (dp_sched_tag_full),
      .dp_sched_mbuf_ready     (dp_sched_mbuf_ready),
      .dp_sched_mbuf_release   (dp_sched_mbuf_release),
      .dp_sched_scrub_drop     (1'b0),
      .dp_sched_scrub_drop_mbuf(1'b0),
      .sched_idle              (sched_idle)
  );

  cmb_bank_timing u_bank_timing (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .pack_issue_s3          (pack_issue_s3),
      .timing_sched_ready     (timing_sched_ready),
      .timing_sched_open_row  (timing_sched_open_row),
      .pack_timing_query_s3   (pack_timing_query_s3),
      .timing_pack_earliest_s3(timing_pack_earliest_s3)
  );

  cmb_slot_packer u_slot_packer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .sched_pack_pick_s3     (sched_pack_pick_s3),
      .pack_timing_query_s3   (pack_timing_query_s3),
      .timing_pack_earliest_s3(timing_pack_earliest_s3),
      .pack_issue_s3          (pack_issue_s3),
      .phy_slot_q             (phy_slot)
  );

  cmb_sched_timing_mon u_timing_mon (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .phy_slot(phy_slot),
      .enable  (1'b1)
  );

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------

  string       test_name;
  int unsigned seed;
  int unsigned num_items;
  int unsigned ins_percent;
  int unsigned write_percent;
  int unsigned partial_percent;
  int unsigned tag_cap;
  int unsigned force_full_percent;
  int unsigned hold_period;
  int          bank_pool          [$];
  int unsigned num_rows;
  int unsigned num_cols;

  task automatic set_reference_timing();
    cfg            = '0;
    cfg.tim.rcd    = 43;
    cfg.tim.rp     = 43;
    cfg.tim.ras    = 86;
    cfg.tim.rc     = 128;
    cfg.tim.rrd_s  = 8;
    cfg.tim.rrd_l  = 14;
    cfg.tim.ccd_s  = 8;
    cfg.tim.ccd_l  = 14;
    cfg.tim.wtr_s  = 7;
    cfg.tim.wtr_l  = 27;
    cfg.tim.faw    = 36;
    cfg.tim.rtp    = 20;
    cfg.tim.wr     = 80;
    cfg.tim.rfc_ab = 787;
    cfg.tim.rfc_sb = 347;
    cfg.tim.rtw    = 14;
    cfg.tim.cwl    = 42;
    cfg.tim.xs     = 800;
    cfg.tim.xp     = 20;
    for (int c = 0; c < NumCmdCodes; c++) cfg.occ[c] = 4'd1;
    cfg.occ[CMD_ACT]   = 4'd2;
    cfg.occ[CMD_RD]    = 4'd2;
    cfg.occ[CMD_WR]    = 4'd2;
    cfg.occ[CMD_MRW]   = 4'd2;
    cfg.rd_lat         = 6'd20;
    cfg.wr_dly         = 6'd9;
    cfg.wq_high        = (QueueIdxW + 1)'(QueueDepth * 3 / 4);
    cfg.wq_low         = (QueueIdxW + 1)'(QueueDepth / 4);
    cfg.starve_cap     = 8'd16;
    cfg.page_close     = 1'b0;
    cfg.page_timeout   = 16'd64;
    cfg.hit_cap        = 8'd4;
    cfg.ref_enable     = 1'b0;
    cfg.ref_interval   = 16'd1300;
    cfg.ref_postpone   = 4'd2;
    cfg.ref_pullin     = 4'd0;
    cfg.traffic_enable = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  typedef struct {
    bit write;
    bit partial;
    bit merge;
    int line;
    int bank;
    int row;
    int col;
    int port;
    int key;
    int dep;
    int partner;
    int mbuf;
    bit done;
  } item_t;

  item_t       items           [int];
  int          next_id;
  int          rd_by_key       [int];
  int          wr_by_key       [int];
  int          latest_write    [int];
  int          line_writes     [int] [$];
  int          line_merges     [int] [$];
  int unsigned errors;
  int unsigned outstanding;
  int unsigned inserted;
  int unsigned cas_count;
  int unsigned refab_count;
  int unsigned withheld;
  int unsigned init_done_count;
  longint      cycle;
  longint      last_progress;
  int          free_rd_keys    [$];
  int          free_wr_keys    [$];

  task automatic error(string what);
    errors++;
    if (errors <= 20) $display("sched_tb: cycle %0d: %s", cycle, what);
  endtask

  function automatic int line_of(int bank, int row, int col);
    return (bank << 24) | (row << 8) | col;
  endfunction

  // Data path model: tag FIFO and merge buffers
  int unsigned tag_count;
  longint      tag_pop_at     [        $];
  bit          force_full;
  bit          mbuf_busy      [MergeBufs];
  bit          mbuf_ready_q   [MergeBufs];
  longint      mbuf_ready_at  [MergeBufs];
  longint      mbuf_release_at[MergeBufs];

  always_comb begin
    dp_sched_tag_full = force_full || (tag_count + int'(sched_dp_rd_tag.valid) >= tag_cap);
    for (int b = 0; b < MergeBufs; b++) begin
      dp_sched_mbuf_ready[b]   = mbuf_ready_q[b];
      dp_sched_mbuf_release[b] = mbuf_release_at[b] == cycle;
    end
  end

  // Refresh model
  int          ref_debt;
  int unsigned ref_count;

  always_comb begin
    ref_sched_req         = '0;
    ref_sched_req.pending = ref_debt > 0;
    ref_sched_req.urgent  = ref_debt >= int'(cfg.ref_postpone);
  end

  // Command list model
  cmb_slot_t   list_cmd  [$];
  int unsigned list_pos;
  bit          hold_prev;

  always_comb begin
    init_sched_hold = list_pos < list_cmd.size();
    init_sched_cmd  = init_sched_hold ? list_cmd[list_pos] : '0;
  end

  // ---------------------------------------------------------------------------
  // Cycle checks, in the order things happen in one cycle
  // ---------------------------------------------------------------------------

  task automatic check_slots();
    int rd_slots;
    int wr_slots;
    cmb_slot_t cas;
    rd_slots = 0;
    wr_slots = 0;
    cas = '0;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      if (phy_slot[k].valid) begin
        if (phy_slot[k].cmd == CMD_RD) begin
          rd_slots++;
          cas = phy_slot[k];
        end
        if (phy_slot[k].cmd == CMD_WR) begin
          wr_slots++;
          cas = phy_slot[k];
        end
        if (hold_prev && phy_slot[k].cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE}) begin
          error($sformatf(
                "%s placed while the command list held the scheduler", phy_slot[k].cmd.name()));
        end
      end
    end
    if (rd_slots + wr_slots > 1) error("more than one CAS in a cycle");
    if ((rd_slots == 1) != sched_dp_rd_tag.valid) error("RD and read tag disagree");
    if ((wr_slots == 1) != sched_dp_wr_issue.valid) error("WR and write descriptor disagree");

    if (sched_dp_rd_tag.valid) check_read(cas);
    if (sched_dp_wr_issue.valid) check_write(cas);
  endtask

  task automatic check_read(cmb_slot_t cas);
    int id;
    int line;
    line =
        line_of({sched_dp_rd_tag.bg, sched_dp_rd_tag.ba}, sched_dp_rd_tag.row, sched_dp_rd_tag.col);
    if (cas.bg != sched_dp_rd_tag.bg || cas.ba != sched_dp_rd_tag.ba || cas.addr[10:4] != sched_dp_rd_tag.col) begin
      error("RD address differs from its tag");
    end
    if (tag_count >= tag_cap) error("RD pushed into a full tag FIFO");
    tag_count++;
    tag_pop_at.push_back(cycle + longint'(cfg.rd_lat));

    if (sched_dp_rd_tag.dest == DEST_PORT) begin
      int key;
      key = sched_dp_rd_tag.port * ReturnSlots + sched_dp_rd_tag.rslot;
      if (!rd_by_key.exists(key)) begin
        error($sformatf(
              "RD for unknown read port %0d slot %0d", sched_dp_rd_tag.port, sched_dp_rd_tag.rslot
              ));
        return;
      end
      id = rd_by_key[key];
      rd_by_key.delete(key);
      free_rd_keys.push_back(key);
    end else if (sched_dp_rd_tag.dest == DEST_MERGE) begin
      int b;
      if (line_merges[line].size() == 0) begin
        error("merge RD for a line with no merge read queued");
        return;
      end
      id = line_merges[line].pop_front();
      b  = int'(sched_dp_rd_tag.mbuf);
      if (mbuf_busy[b]) error($sformatf("merge buffer %0d allocated while busy", b));
      mbuf_busy[b] = 1;
      mbuf_ready_at[b] = cycle + longint'(cfg.rd_lat) + 2;
      items[items[id].partner].mbuf = b;
    end else begin
      error("RD with an unexpected destination");
      return;
    end

    if (items[id].line != line) error("RD line differs from its request");
    if (items[id].dep >= 0 && !items[items[id].dep].done) begin
      error($sformatf("read %0d placed before the WR of write %0d it follows", id, items[id].dep));
    end
    items[id].done = 1;
    outstanding--;
    cas_count++;
    last_progress = cycle;
  endtask

  task automatic check_write(cmb_slot_t cas);
    int id;
    int key;
    int line;
    key = sched_dp_wr_issue.port * WriteBufLines + sched_dp_wr_issue.wbuf;
    if (!wr_by_key.exists(key)) begin
      error($sformatf(
            "WR for unknown write port %0d line %0d", sched_dp_wr_issue.port, sched_dp_wr_issue.wbuf
            ));
      return;
    end
    id = wr_by_key[key];
    wr_by_key.delete(key);
    free_wr_keys.push_back(key);
    line = items[id].line;

    if (cas.bg != items[id].bank[BankW-1:BaW] || cas.ba != items[id].bank[BaW-1:0] ||
        int'(cas.addr[10:4]) != items[id].col) begin
      error("WR address differs from its request");
    end
    if (line_writes[line].size() == 0 || line_writes[line][0] != id) begin
      error($sformatf("write %0d to line %0h placed out of insertion order", id, line));
    end else begin
      void'(line_writes[line].pop_front());
    end
    if (items[id].dep >= 0 && !items[items[id].dep].done)
      error("WR placed before the write it follows");
    if (sched_dp_wr_issue.partial != items[id].partial)
      error("write descriptor partial flag wrong");

    // Fetch parity of the data cycle
    if (((int'(cycle_parity) + int'(cfg.wr_dly) + sched_dp_wr_issue.port + ScIndex) % 2) != 0) begin
      error($sformatf("WR from port %0d breaks the fetch parity rule", sched_dp_wr_issue.port));
    end

    if (items[id].partial) begin
      int b;
      b = int'(sched_dp_wr_issue.mbuf);
      if (items[id].mbuf != b)
        error($sformatf(
              "partial write %0d uses buffer %0d, its merge read got %0d", id, b, items[id].mbuf));
      if (!mbuf_ready_q[b]) error("partial WR placed before its merge data was ready");
      mbuf_release_at[b] = cycle + longint'(cfg.wr_dly) - 1;
    end

    if (latest_write.exists(line) && latest_write[line] == id) latest_write.delete(line);
    items[id].done = 1;
    outstanding--;
    cas_count++;
    last_progress = cycle;
  endtask

  task automatic record_insertion();
    cmb_line_req_t r;
    int line;
    int dep;
    int id;
    r = arb_sched_ins_req_s2;
    line = line_of({r.bg, r.ba}, r.row, r.col);
    dep = latest_write.exists(line) ? latest_write[line] : -1;
    if (dep >= 0 && items[dep].done) dep = -1;

    id = next_id++;
    items[id] = '{
        write: r.write,
        partial: r.partial,
        merge: 1'b0,
        line: line,
        bank: {r.bg, r.ba},
        row: r.row,
        col: r.col,
        port: r.port,
        key: 0,
        dep: dep,
        partner: -1,
        mbuf: -1,
        done: 1'b0
    };
    outstanding++;
    inserted++;
    if (r.write) begin
      int key;
      key = r.port * WriteBufLines + r.wbuf;
      if (wr_by_key.exists(key)) error("bench reused a write buffer line");
      wr_by_key[key] = id;
      line_writes[line].push_back(id);
      latest_write[line] = id;
      if (r.partial) begin
        int mid;
        mid = next_id++;
        items[mid] = items[id];
        items[mid].write = 1'b0;
        items[mid].merge = 1'b1;
        items[mid].partner = id;
        items[id].partner = mid;
        line_merges[line].push_back(mid);
        outstanding++;
      end
    end else begin
      rd_by_key[r.port*ReturnSlots+r.rslot] = id;
    end
  endtask

  task automatic data_path_step();
    if (tag_pop_at.size() != 0 && tag_pop_at[0] == cycle) begin
      void'(tag_pop_at.pop_front());
      tag_count--;
    end
    for (int b = 0; b < MergeBufs; b++) begin
      if (mbuf_busy[b] && mbuf_ready_at[b] == cycle) mbuf_ready_q[b] = 1;
      if (mbuf_release_at[b] == cycle) begin
        mbuf_busy[b] = 0;
        mbuf_ready_q[b] = 0;
      end
    end
    force_full = ($urandom_range(99) < force_full_percent);
  endtask

  task automatic refresh_step();
    static int unsigned interval_count = 0;
    for (int p = 0; p < NumPicks; p++) begin
      if (pack_issue_s3[p].valid && pack_issue_s3[p].cmd == CMD_REFAB) begin
        ref_debt--;
        refab_count++;
      end
    end
    if (cfg.ref_enable) begin
      if (interval_count + 1 >= cfg.ref_interval) begin
        interval_count = 0;
        if (ref_debt >= int'(cfg.ref_postpone)) error("refresh debt passed its limit");
        ref_debt++;
      end else begin
        interval_count++;
      end
    end
  endtask

  task automatic list_step();
    if (pack_issue_s3[PICK_MAINT].valid && init_sched_hold) begin
      if (!sched_init_cmd_done) error("list command placed without done");
    end
    if (sched_init_cmd_done) begin
      if (!init_sched_hold) error("command done outside a list");
      init_done_count++;
      list_pos++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus: the arbiter's registered grant
  // ---------------------------------------------------------------------------

  int unsigned stream_col;

  task automatic next_request(output bit valid, output cmb_line_req_t r);
    bit write;
    bit partial;
    int bank;
    valid = 0;
    r = '0;
    if (inserted >= num_items || $urandom_range(99) >= ins_percent) return;
    write   = $urandom_range(99) < write_percent;
    partial = write && $urandom_range(99) < partial_percent;
    if (write && (sched_arb_wr_free == 0 || free_wr_keys.size() == 0)) return;
    if (write && partial && sched_arb_rd_free == 0) return;
    if (!write && (sched_arb_rd_free == 0 || free_rd_keys.size() == 0)) return;

    bank = bank_pool[$urandom_range(bank_pool.size()-1)];
    r.write = write;
    r.partial = partial;
    r.qos = 4'($urandom_range(15));
    r.bg = bank[BankW-1:BaW];
    r.ba = bank[BaW-1:0];
    r.row = RowW'($urandom_range(num_rows - 1));
    r.col = ColLineW'($urandom_range(num_cols - 1));
    if (test_name == "refresh") begin
      r.row = 17'd7;
      r.col = ColLineW'(stream_col++ % 64);
    end
    if (write) begin
      int k;
      int pick;
      pick = $urandom_range(free_wr_keys.size() - 1);
      k = free_wr_keys[pick];
      free_wr_keys.delete(pick);
      r.port = PortW'(k / WriteBufLines);
      r.wbuf = WriteBufW'(k % WriteBufLines);
      r.strobe_idx = StrobeIdxW'($urandom_range(3));
    end else begin
      int k;
      int pick;
      pick = $urandom_range(free_rd_keys.size() - 1);
      k = free_rd_keys[pick];
      free_rd_keys.delete(pick);
      r.port  = PortW'(k / ReturnSlots);
      r.rslot = ReturnSlotW'(k % ReturnSlots);
    end
    valid = 1;
  endtask

  // Directed sequence for the merge buffer case
  cmb_line_req_t directed[$];

  task automatic merge_case(int bank, int rows_apart);
    cmb_line_req_t r;
    int k;
    // Full write, then a partial write to the same line (its merge read depends on the write)
    r = '0;
    r.bg = bank[BankW-1:BaW];
    r.ba = bank[BaW-1:0];
    r.row = 17'd1;
    r.col = 7'd0;
    r.write = 1'b1;
    for (int i = 0; i < 4; i++) begin
      k = free_wr_keys.pop_front();
      r.port = PortW'(k / WriteBufLines);
      r.wbuf = WriteBufW'(k % WriteBufLines);
      r.partial = i != 0;
      if (i >= 2) begin
        r.row = 17'(1 + rows_apart);
        r.col = 7'(i);
      end
      directed.push_back(r);
    end
  endtask

  // Directed sequence for the open-page case: hits to one row, all queued
  // before the first CAS, so in close-page mode only the last CAS may carry
  // auto-precharge and the bank takes exactly one ACT.
  int unsigned round_act;
  int unsigned round_cas;
  int unsigned round_ap;
  int unsigned round_ap_at;

  task automatic row_hit_case(int bank, int row, int reads, int writes);
    cmb_line_req_t r;
    int k;
    for (int i = 0; i < reads + writes; i++) begin
      r = '0;
      r.bg = bank[BankW-1:BaW];
      r.ba = bank[BaW-1:0];
      r.row = RowW'(row);
      r.col = ColLineW'(i);
      r.write = i >= reads;
      if (r.write) begin
        k = free_wr_keys.pop_front();
        r.port = PortW'(k / WriteBufLines);
        r.wbuf = WriteBufW'(k % WriteBufLines);
      end else begin
        k = free_rd_keys.pop_front();
        r.port  = PortW'(k / ReturnSlots);
        r.rslot = ReturnSlotW'(k % ReturnSlots);
      end
      directed.push_back(r);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < SlotsPerCycle; k++) begin
        if (phy_slot[k].valid && phy_slot[k].cmd == CMD_ACT) round_act++;
        if (phy_slot[k].valid && phy_slot[k].cmd inside {CMD_RD, CMD_WR}) begin
          round_cas++;
          if (phy_slot[k].ap) begin
            round_ap++;
            round_ap_at = round_cas;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      data_path_step();
      check_slots();
      refresh_step();
      list_step();
      if (arb_sched_ins_valid_s2) record_insertion();
      for (int p = 0; p < NumPicks; p++) begin
        if (sched_pack_pick_s3[p].valid && !pack_issue_s3[p].valid) withheld++;
      end
      if (pack_issue_s3[PICK_CAS].valid && pack_issue_s3[PICK_CAS].cmd == CMD_RD && dp_sched_tag_full) begin
        error("RD placed while the tag FIFO was full");
      end
      hold_prev = init_sched_hold;
      cycle_parity <= !cycle_parity;
      cycle <= cycle + 1;

      // Grant for the next cycle
      if (directed.size() != 0) begin
        bit ok;
        ok = sched_arb_wr_free != 0 && sched_arb_rd_free != 0;
        arb_sched_ins_valid_s2 <= ok;
        if (ok) arb_sched_ins_req_s2 <= directed.pop_front();
      end else begin
        bit v;
        cmb_line_req_t r;
        next_request(v, r);
        arb_sched_ins_valid_s2 <= v;
        arb_sched_ins_req_s2   <= r;
      end

      // Command list in the middle of traffic
      if (hold_period != 0 && cycle % hold_period == hold_period - 1 && !init_sched_hold) begin
        cmb_slot_t s;
        s = '0;
        s.valid = 1'b1;
        s.cmd = CMD_PREA;
        list_cmd.push_back(s);
        s.cmd  = CMD_MRW;
        s.addr = 17'h0123;
        list_cmd.push_back(s);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  task automatic run_until_drained(longint limit);
    while (cycle < limit && (inserted < num_items || directed.size() != 0 || outstanding != 0 ||
                             !sched_idle || init_sched_hold)) begin
      @(posedge clk);
      if (outstanding != 0 && cycle - last_progress > HangCycles) begin
        error($sformatf("no CAS for %0d cycles with %0d requests queued", HangCycles, outstanding));
        return;
      end
    end
    if (cycle >= limit) error("cycle watchdog expired");
  endtask

  initial begin
    int rounds;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);

    set_reference_timing();
    num_items = 2000;
    ins_percent = 70;
    write_percent = 35;
    partial_percent = 25;
    tag_cap = 24;
    force_full_percent = 0;
    hold_period = 0;
    num_rows = 3;
    num_cols = 6;
    for (int i = 0; i < 6; i++) bank_pool.push_back($urandom_range(NumBanks - 1));
    for (int k = 0; k < NumPorts * ReturnSlots; k++) free_rd_keys.push_back(k);
    for (int k = 0; k < NumPorts * WriteBufLines; k++) free_wr_keys.push_back(k);

    case (test_name)
      "random": begin
        if (seed % 3 == 1) cfg.page_close = 1'b1;
        if (seed % 3 == 2) cfg.page_timeout = 16'd0;
        cfg.ref_enable = 1'b1;
      end
      "withhold": begin
        write_percent = 20;
        tag_cap = 2;
        force_full_percent = 30;
        hold_period = 400;
        cfg.tim.ccd_s = 11'd16;
      end
      "refresh": begin
        num_items = 6000;
        ins_percent = 100;
        write_percent = 0;
        bank_pool = '{3};
        cfg.ref_enable = 1'b1;
        cfg.ref_interval = 16'd150;
        cfg.page_timeout = 16'd0;
      end
      "merge2": begin
        num_items = 0;
      end
      "ccdl": begin
        // A long tCCD_L, so the same-group WR spacing outlasts the two-cycle
        // bank group masks of the select stage.
        write_percent = 70;
        partial_percent = 0;
        cfg.tim.ccd_l = 40;
        bank_pool = '{};
        for (int g = 0; g < 2; g++) for (int a = 0; a < 3; a++) bank_pool.push_back(g * 4 + a);
      end
      "openpage": begin
        num_items = 0;
        cfg.page_close = 1'b1;
        cfg.page_timeout = 16'd0;
      end
      default: begin
        $display("sched_tb: unknown test %s", test_name);
        $finish;
      end
    endcase

    // Reset
    rst_n = 1'b0;
    cycle_parity = 1'b0;
    arb_sched_ins_valid_s2 = 1'b0;
    arb_sched_ins_req_s2 = '0;
    ref_debt = 0;
    list_pos = 0;
    hold_prev = 0;
    cycle = 0;
    last_progress = 0;
    next_id = 0;
    for (int b = 0; b < MergeBufs; b++) begin
      mbuf_busy[b] = 0;
      mbuf_ready_q[b] = 0;
      mbuf_release_at[b] = -1;
      mbuf_ready_at[b] = -1;
    end
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // A short command list before traffic
    begin
      cmb_slot_t s;
      s = '0;
      s.valid = 1'b1;
      s.cmd = CMD_PREA;
      list_cmd.push_back(s);
      s.cmd  = CMD_MRW;
      s.addr = 17'h0055;
      list_cmd.push_back(s);
      s.cmd = CMD_REFAB;
      list_cmd.push_back(s);
    end

    if (test_name == "merge2") begin
      rounds = 8;
      for (int i = 0; i < rounds; i++) begin
        merge_case($urandom_range(NumBanks - 1), 1 + i % 3);
        run_until_drained(cycle + 20000);
      end
    end else if (test_name == "openpage") begin
      rounds = 8;
      run_until_drained(cycle + 20000);
      for (int i = 0; i < rounds; i++) begin
        int reads;
        int writes;
        int bank;
        reads  = (i % 2 == 0) ? 0 : 1;
        writes = 2 + i % 3;
        bank   = $urandom_range(NumBanks - 1);
        round_act = 0;
        round_cas = 0;
        round_ap = 0;
        round_ap_at = 0;
        row_hit_case(bank, 5 + i, reads, writes);
        run_until_drained(cycle + 20000);
        repeat (10) @(posedge clk);
        if (round_act != 1 || round_cas != reads + writes || round_ap != 1 ||
            round_ap_at != reads + writes) begin
          error($sformatf(
                "bank %0d with %0d queued hits: %0d ACT, %0d CAS, auto-precharge on %0d CAS (last at %0d)",
                bank, reads + writes, round_act, round_cas, round_ap, round_ap_at));
        end
      end
    end else begin
      run_until_drained(MaxCycles);
    end
    repeat (50) @(posedge clk);

    // Final checks
    if (outstanding != 0) error($sformatf("%0d requests never got their CAS", outstanding));
    if (!sched_idle) error("scheduler not idle after the traffic drained");
    if (init_done_count != list_cmd.size()) error("command list not completed");
    if (u_timing_mon.errors != 0) error($sformatf("%0d timing violations", u_timing_mon.errors));
    if (test_name == "withhold" && withheld == 0) error("no pick was withheld");
    if (test_name == "refresh" && refab_count < cycle / cfg.ref_interval - cfg.ref_postpone - 1) begin
      error($sformatf("only %0d REFab in %0d cycles", refab_count, cycle));
    end
    if (test_name == "merge2" && cas_count != 8 * 7)
      error($sformatf("merge case placed %0d CAS", cas_count));

    $display(
        "sched_tb: test %s seed %0d depth %0d: %0d requests, %0d CAS, %0d REFab, %0d withheld, %0d cycles",
        test_name, seed, QueueDepth, inserted, cas_count, refab_count, withheld, cycle);
    if (errors == 0) $display("RESULT: PASS %s seed %0d depth %0d", test_name, seed, QueueDepth);
    else
      $display(
          "RESULT: FAIL %s seed %0d depth %0d (%0d errors)", test_name, seed, QueueDepth, errors
      );
    $finish;
  end

endmodule
