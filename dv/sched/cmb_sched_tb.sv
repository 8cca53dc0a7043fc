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
  cmb_line_req_t                        arb_ins_req_s1;
  logic                                 arb_ins_valid_s1;
  logic            [       RowW-1:0]    timing_sched_ins_row;
  cmb_ref_req_t                         ref_sched_req;
  logic                                 init_sched_hold;
  cmb_slot_t                            init_sched_cmd;
  logic                                 sched_init_cmd_done;
  cmb_slot_t       [ NumPicks-1:0]      sched_pack_pick_s3;
  logic            [ NumPicks-1:0][SlotsPerCycle-1:0] timing_pack_legal_s3;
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
      .timing_sched_ins_row    (timing_sched_ins_row),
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
      .arb_timing_ins_bank_s1 ({arb_ins_req_s1.bg, arb_ins_req_s1.ba}),
      .arb_timing_ins_valid_s1(arb_ins_valid_s1),
      .timing_sched_ins_row   (timing_sched_ins_row),
      .sched_timing_pick_s3   (sched_pack_pick_s3),
      .timing_pack_legal_s3   (timing_pack_legal_s3),
      .timing_regs_quiet      ()
  );

  cmb_slot_packer u_slot_packer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .sched_pack_pick_s3     (sched_pack_pick_s3),
      .timing_pack_legal_s3   (timing_pack_legal_s3),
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
    int expected;
    bit done;
  } item_t;

  item_t       items           [int];
  int          next_id;
  int          rd_by_key       [int];
  int          wr_by_key       [int];
  int          latest_write    [int];
  int          line_writes     [int] [$];
  int          line_merges     [int] [$];
  int          line_version    [int];
  int          line_newest     [int];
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

  // Refresh model. In same-bank mode the debt counts whole rounds of four
  // REFsb, one per bank index, and the next owed index is requested.
  int          ref_debt;
  int unsigned ref_count;
  bit          ref_sb_mode;
  bit  [3:0]   ref_sb_done;
  int unsigned ref_sb_index;
  bit          rfm_pending;
  bit          rfm_same_bank;
  int unsigned rfm_ba;
  bit  [NumBanks-1:0] act_block;

  always_comb begin
    ref_sched_req               = '0;
    ref_sched_req.pending       = ref_debt > 0;
    ref_sched_req.urgent        = ref_debt >= int'(cfg.ref_postpone);
    ref_sched_req.same_bank     = ref_sb_mode;
    ref_sched_req.ba            = BaW'(ref_sb_index);
    ref_sched_req.rfm_pending   = rfm_pending;
    ref_sched_req.rfm_same_bank = rfm_same_bank;
    ref_sched_req.rfm_ba        = BaW'(rfm_ba);
    ref_sched_req.act_block     = act_block;
    // A refresh that an RFM waits behind is urgent
    if (ref_debt > 0 && rfm_pending && (!ref_sb_mode || !rfm_same_bank || ref_sb_index == rfm_ba)) begin
      ref_sched_req.urgent = 1'b1;
    end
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
    phy_cas_bank = -1;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      if (phy_slot[k].valid) begin
        int b;
        b = {phy_slot[k].bg, phy_slot[k].ba};
        if (phy_slot[k].cmd == CMD_ACT && act_block_prev[b]) begin
          error($sformatf("ACT to blocked bank %0d", b));
        end
        if (rfm_pending && cycle > rfm_seen_at + 5 && phy_slot[k].cmd inside {CMD_ACT, CMD_RD, CMD_WR} &&
            (!rfm_same_bank || b % 4 == rfm_ba)) begin
          error($sformatf("%s to bank %0d while an RFM waits on it", phy_slot[k].cmd.name(), b));
        end
        if (phy_slot[k].cmd inside {CMD_RD, CMD_WR}) begin
          phy_cas_bank = b;
          if (first_cas_cycle == 0) first_cas_cycle = cycle;
          last_cas_cycle = cycle;
        end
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
      rd_open_ids.delete(id);
      free_rd_keys.push_back(key);
      if (hc_armed && !hc_closed && items[id].bank == hc_bank) begin
        if (items[id].row == 9) hc_closed = 1;
        else if (id > hc_miss_id) hc_hits++;
      end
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

    // Data model: a read sees the newest write inserted before it or a later
    // one, and a merge read exactly the write its partial write follows.
    begin
      int version;
      version = line_version.exists(line) ? line_version[line] : -1;
      if (version < items[id].expected || (items[id].merge && version != items[id].expected)) begin
        error($sformatf("read %0d of line %0h returns write %0d, expected write %0d%s", id, line,
                        version, items[id].expected, items[id].merge ? "" : " or newer"));
      end
    end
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
    line_version[line] = id;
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
        expected: line_newest.exists(line) ? line_newest[line] : -1,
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
      line_newest[line] = id;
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
      rd_open_ids[id] = 1;
    end
    if (test_name == "hitcap" && !r.write && int'({r.bg, r.ba}) == hc_bank && r.row == 17'd9) begin
      hc_armed   = 1;
      hc_closed  = 0;
      hc_hits    = 0;
      hc_miss_id = id;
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

  int unsigned refsb_count;
  int unsigned rfm_count;
  int unsigned cas_in_refsb;
  longint      refsb_busy_until [4];
  longint      rfm_seen_at;
  longint      ref_pending_since;
  int          phy_cas_bank;
  longint      first_cas_cycle;
  longint      last_cas_cycle;

  task automatic refresh_step();
    static int unsigned interval_count = 0;
    for (int p = 0; p < NumPicks; p++) begin
      if (pack_issue_s3[p].valid && !init_sched_hold) begin
        case (pack_issue_s3[p].cmd)
          CMD_REFAB: begin
            if (ref_debt == 0 || ref_sb_mode) error("REFab placed without its request");
            ref_debt--;
            refab_count++;
          end
          CMD_REFSB: begin
            if (ref_debt == 0 || !ref_sb_mode || int'(pack_issue_s3[p].ba) != ref_sb_index) begin
              error($sformatf("REFsb to index %0d placed, index %0d requested", pack_issue_s3[p].ba,
                              ref_sb_index));
            end
            refsb_count++;
            refsb_busy_until[pack_issue_s3[p].ba] = cycle + longint'(cfg.tim.rfc_sb) / 8;
            ref_sb_done[ref_sb_index] = 1'b1;
            ref_sb_index = (ref_sb_index + 1) % 4;
            if (ref_sb_done == 4'hf) begin
              ref_sb_done = '0;
              ref_debt--;
            end
          end
          CMD_RFMAB, CMD_RFMSB: begin
            if (!rfm_pending || (pack_issue_s3[p].cmd == CMD_RFMSB) != rfm_same_bank ||
                (rfm_same_bank && int'(pack_issue_s3[p].ba) != rfm_ba)) begin
              error("RFM placed without its request");
            end
            if (ref_debt > 0 && cycle - ref_pending_since > 3 &&
                (!ref_sb_mode || !rfm_same_bank || ref_sb_index == rfm_ba)) begin
              error("RFM placed before the refresh it waits behind");
            end
            rfm_pending = 0;
            rfm_count++;
          end
          default: ;
        endcase
      end
    end

    // Traffic in the other banks while a same-bank refresh runs
    if (phy_cas_bank >= 0) begin
      for (int a = 0; a < 4; a++) begin
        if (refsb_busy_until[a] >= cycle && phy_cas_bank % 4 != a) cas_in_refsb++;
      end
    end

    if (cfg.ref_enable) begin
      if (interval_count + 1 >= cfg.ref_interval) begin
        interval_count = 0;
        if (ref_debt >= int'(cfg.ref_postpone)) error("refresh debt passed its limit");
        if (ref_debt == 0) ref_pending_since = cycle;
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

  // Queue entries taken by the grant in stage one, which the free counts do not
  // show until it is inserted
  function automatic int wr_granted_s1();
    return (arb_ins_valid_s1 && arb_ins_req_s1.write) ? 1 : 0;
  endfunction

  function automatic int rd_granted_s1();
    return (arb_ins_valid_s1 && (!arb_ins_req_s1.write || arb_ins_req_s1.partial)) ? 1 : 0;
  endfunction

  task automatic next_request(output bit valid, output cmb_line_req_t r);
    bit write;
    bit partial;
    int bank;
    valid = 0;
    r = '0;
    if (inserted >= num_items || $urandom_range(99) >= ins_percent) return;
    write   = $urandom_range(99) < write_percent;
    partial = write && $urandom_range(99) < partial_percent;
    if (write && (sched_arb_wr_free <= wr_granted_s1() || free_wr_keys.size() == 0)) return;
    if (write && partial && sched_arb_rd_free <= rd_granted_s1()) return;
    if (!write && (sched_arb_rd_free <= rd_granted_s1() || free_rd_keys.size() == 0)) return;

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

  // RFM requests and activate blocking for the rfm case
  int unsigned rfm_raised;
  longint      block_until;

  // The slots checked in a cycle were placed two edges back, under the
  // blocking of that time
  bit [NumBanks-1:0] act_block_prev;

  task automatic maintenance_stimulus();
    act_block_prev = act_block;
    if (test_name != "rfm") return;
    if (!rfm_pending && cycle % 250 == 0 && cycle > 500) begin
      rfm_pending   = 1;
      rfm_same_bank = $urandom_range(3) != 0;
      rfm_ba        = $urandom_range(3);
      rfm_seen_at   = cycle;
      rfm_raised++;
    end
    if (cycle % 600 == 0 && cycle > 500) begin
      act_block = '0;
      for (int i = 0; i < 2; i++) act_block[bank_pool[$urandom_range(bank_pool.size()-1)]] = 1'b1;
      block_until = cycle + 300;
    end
    if (cycle == block_until) act_block = '0;
  endtask

  // Batching model. A read counts as ready once queued with its write done.
  // Runs are counted in placed CAS commands, as seen on the slots.
  int          rd_open_ids     [int];
  int unsigned rd_total;
  int unsigned wr_total;
  int unsigned run_count;
  bit          run_wr;
  bit          run_valid;
  int unsigned wr_run_ready;
  bit          wr_run_capped;
  bit          rd_run_owed;
  longint      last_drought;
  longint      run_start;
  int unsigned owed_runs;
  int unsigned short_runs;

  function automatic bit read_ready_now();
    foreach (rd_open_ids[id]) begin
      if (items[id].dep < 0 || items[items[id].dep].done) return 1;
    end
    return 0;
  endfunction

  function automatic int write_ready_count();
    int n;
    n = 0;
    foreach (items[id]) begin
      if (items[id].write && !items[id].done && (items[id].dep < 0 || items[items[id].dep].done)) n++;
    end
    return n;
  endfunction

  task automatic batch_step();
    bit rd_cas;
    bit wr_cas;
    rd_cas = 0;
    wr_cas = 0;
    for (int k = 0; k < SlotsPerCycle; k++) begin
      if (phy_slot[k].valid && phy_slot[k].cmd == CMD_RD) rd_cas = 1;
      if (phy_slot[k].valid && phy_slot[k].cmd == CMD_WR) wr_cas = 1;
    end
    if (!read_ready_now()) last_drought = cycle;
    if (!(rd_cas || wr_cas)) return;
    if (rd_cas) rd_total++;
    if (wr_cas) wr_total++;

    if (run_valid && wr_cas == run_wr) begin
      run_count++;
    end else begin
      // A write run ends: was it ended by its cap with reads ready throughout?
      if (run_valid && run_wr) begin
        rd_run_owed = cfg.starve_cap != 0 && last_drought < run_start - 3 &&
                      run_count >= int'(cfg.starve_cap) &&
                      test_name == "batch" && outstanding_writes() > int'(cfg.wq_low) + 4;
        if (rd_run_owed) owed_runs++;
      end
      // A read run ends: it must have reached its cap unless reads ran dry
      if (run_valid && !run_wr && rd_run_owed) begin
        if (run_count < int'(cfg.starve_cap) && last_drought < run_start - 3) begin
          short_runs++;
          error($sformatf("read batch of %0d after a write batch ended at its cap", run_count));
        end
        rd_run_owed = 0;
      end
      run_valid = 1;
      run_wr    = wr_cas;
      run_count = 1;
      run_start = cycle;
    end

    // While reads stay ready, a write batch ends at its cap
    if (run_wr && cfg.starve_cap != 0 && last_drought < run_start - 3 &&
        run_count > int'(cfg.starve_cap) + 4) begin
      error($sformatf("write batch of %0d while reads were ready", run_count));
      run_start = cycle + 4;
    end
  endtask

  function automatic int outstanding_writes();
    int n;
    n = 0;
    foreach (items[id]) if (items[id].write && !items[id].done) n++;
    return n;
  endfunction

  // Hit cap case: hits to one row, then a miss to the same bank
  int          hc_bank = -1;
  bit          hc_armed;
  bit          hc_closed;
  int unsigned hc_hits;
  int          hc_miss_id;

  always @(posedge clk) begin
    if (rst_n) begin
      data_path_step();
      check_slots();
      refresh_step();
      list_step();
      batch_step();
      if (arb_sched_ins_valid_s2) record_insertion();
      maintenance_stimulus();
      for (int p = 0; p < NumPicks; p++) begin
        if (sched_pack_pick_s3[p].valid && !pack_issue_s3[p].valid) withheld++;
      end
      if (pack_issue_s3[PICK_CAS].valid && pack_issue_s3[PICK_CAS].cmd == CMD_RD && dp_sched_tag_full) begin
        error("RD placed while the tag FIFO was full");
      end
      hold_prev = init_sched_hold;
      cycle_parity <= !cycle_parity;
      cycle <= cycle + 1;

      // Grant in stage one, inserted one cycle later. The timing engine reads the
      // granted bank's open row in the grant cycle, as in the subchannel.
      arb_sched_ins_valid_s2 <= arb_ins_valid_s1;
      arb_sched_ins_req_s2   <= arb_ins_req_s1;
      if (directed.size() != 0) begin
        bit ok;
        ok = sched_arb_wr_free > wr_granted_s1() && sched_arb_rd_free > rd_granted_s1();
        arb_ins_valid_s1 <= ok;
        if (ok) arb_ins_req_s1 <= directed.pop_front();
      end else begin
        bit v;
        cmb_line_req_t r;
        next_request(v, r);
        arb_ins_valid_s1 <= v;
        arb_ins_req_s1   <= r;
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

  // Scheduler state at a hang, for the log
  task automatic dump_state();
    $display("sched_tb: dir_wr %0d rd_avail %0d wr_avail %0d open %h act_ok %h pre_ok %h",
             u_sched.dir_wr_q, u_sched.rd_avail_s2, u_sched.wr_avail_s2,
             timing_sched_ready.open, timing_sched_ready.act_ok, timing_sched_ready.pre_ok);
    $display("sched_tb: rq_ready %h wq_ready %h rd_cas %h wr_cas %h rd_act %h wr_act %h pre %h",
             u_sched.rq_ready, u_sched.wq_ready, u_sched.rd_cas_s2, u_sched.wr_cas_s2,
             u_sched.rd_act_s2, u_sched.wr_act_s2, u_sched.rd_pre_s2 | u_sched.wr_pre_s2);
    for (int e = 0; e < QueueDepth; e++) begin
      if (u_sched.wq_entry[e].valid)
        $display("sched_tb: wq %0d bank %0d row %0d hit %0d dep %0d/%0d partial %0d mbuf %0d/%0d",
                 e, {u_sched.wq_entry[e].bg, u_sched.wq_entry[e].ba},
                 u_sched.wq_entry[e].row, u_sched.wq_entry[e].row_hit,
                 u_sched.wq_entry[e].dep_valid, u_sched.wq_entry[e].dep_idx,
                 u_sched.wq_entry[e].partial, u_sched.wq_entry[e].mbuf_valid,
                 u_sched.wq_entry[e].mbuf);
      if (u_sched.rq_entry[e].valid)
        $display("sched_tb: rq %0d bank %0d row %0d hit %0d dep %0d/%0d merge %0d",
                 e, {u_sched.rq_entry[e].bg, u_sched.rq_entry[e].ba},
                 u_sched.rq_entry[e].row, u_sched.rq_entry[e].row_hit,
                 u_sched.rq_entry[e].dep_valid, u_sched.rq_entry[e].dep_idx,
                 u_sched.rq_entry[e].merge);
    end
  endtask

  task automatic run_until_drained(longint limit);
    while (cycle < limit && (inserted < num_items || directed.size() != 0 || outstanding != 0 ||
                             !sched_idle || init_sched_hold)) begin
      @(posedge clk);
      if (outstanding != 0 && cycle - last_progress > HangCycles) begin
        error($sformatf("no CAS for %0d cycles with %0d requests queued", HangCycles, outstanding));
        dump_state();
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
      "raw": begin
        // Few lines, so reads and writes meet on them all the time
        num_items = 3000;
        write_percent = 50;
        partial_percent = 20;
        num_rows = 2;
        num_cols = 2;
        bank_pool = '{};
        for (int i = 0; i < 2; i++) bank_pool.push_back($urandom_range(NumBanks - 1));
      end
      "bgroup": begin
        // Row hits in four bank groups, so a CAS can go every cycle
        num_items = 3000;
        ins_percent = 100;
        write_percent = 0;
        num_rows = 1;
        num_cols = 128;
        cfg.page_timeout = 16'd0;
        bank_pool = '{};
        for (int g = 0; g < 4; g++) bank_pool.push_back(g * 8 + $urandom_range(3));
      end
      "batch": begin
        num_items = 4000;
        ins_percent = 100;
        write_percent = 60;
        partial_percent = 0;
        num_rows = 64;
        num_cols = 64;
        bank_pool = '{};
        for (int b = 0; b < NumBanks; b++) bank_pool.push_back(b);
      end
      "hitcap": begin
        num_items = 0;
        cfg.page_timeout = 16'd0;
      end
      "refsb": begin
        num_items = 4000;
        ref_sb_mode = 1;
        cfg.ref_enable = 1'b1;
        cfg.ref_same_bank = 1'b1;
        cfg.ref_interval = 16'd300;
        num_rows = 8;
        bank_pool = '{};
        for (int b = 0; b < NumBanks; b++) bank_pool.push_back(b);
      end
      "rfm": begin
        num_items = 4000;
        ref_sb_mode = 1;
        cfg.ref_enable = 1'b1;
        cfg.ref_same_bank = 1'b1;
        cfg.ref_interval = 16'd400;
        num_rows = 4;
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
    arb_ins_valid_s1 = 1'b0;
    arb_ins_req_s1 = '0;
    ref_debt = 0;
    ref_sb_done = '0;
    ref_sb_index = 0;
    rfm_pending = 0;
    rfm_same_bank = 0;
    rfm_ba = 0;
    act_block = '0;
    block_until = -1;
    rfm_seen_at = 0;
    ref_pending_since = 0;
    for (int a = 0; a < 4; a++) refsb_busy_until[a] = -1000;
    last_drought = 0;
    run_valid = 0;
    rd_run_owed = 0;
    first_cas_cycle = 0;
    last_cas_cycle = 0;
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
    end else if (test_name == "hitcap") begin
      // A port polls one row while another waits on a second row of the bank:
      // two hits, the miss, then a stream of hits that arrive after the miss.
      rounds = 9;
      run_until_drained(cycle + 20000);
      for (int i = 0; i < rounds; i++) begin
        cmb_line_req_t r;
        int k;
        cfg.hit_cap = CapW'((i % 3) * 3);
        hc_bank = $urandom_range(NumBanks - 1);
        hc_armed = 0;
        row_hit_case(hc_bank, 5, 2, 0);
        while (phy_cas_bank != hc_bank) @(posedge clk);
        r = '0;
        r.bg = hc_bank[BankW-1:BaW];
        r.ba = hc_bank[BaW-1:0];
        r.row = 17'd9;
        r.col = 7'd100;
        k = free_rd_keys.pop_front();
        r.port = PortW'(k / ReturnSlots);
        r.rslot = ReturnSlotW'(k % ReturnSlots);
        directed.push_back(r);
        for (int c = 0; c < 30; c++) begin
          r.row = 17'd5;
          r.col = ColLineW'(2 + c);
          k = free_rd_keys.pop_front();
          r.port = PortW'(k / ReturnSlots);
          r.rslot = ReturnSlotW'(k % ReturnSlots);
          directed.push_back(r);
        end
        run_until_drained(cycle + 20000);
        if (!hc_closed) error("the miss of the hit cap case was never served");
        if (hc_hits > int'(cfg.hit_cap) + 3) begin
          error($sformatf("%0d hits served after a miss waited, cap %0d", hc_hits, cfg.hit_cap));
        end
        $display("sched_tb: hit cap %0d: %0d later hits served while the miss waited", cfg.hit_cap,
                 hc_hits);
      end
    end else begin
      run_until_drained(MaxCycles);
    end
    // Open pages may still time out and close
    repeat (50) @(posedge clk);
    for (int i = 0; i < 200 && !sched_idle; i++) @(posedge clk);

    // Final checks
    if (outstanding != 0) error($sformatf("%0d requests never got their CAS", outstanding));
    if (!sched_idle) begin
      error("scheduler not idle after the traffic drained");
      for (int p = 0; p < NumPicks; p++) begin
        $display("sched_tb: pick %0d valid %0d cmd %s bank %0d placed %0d", p,
                 sched_pack_pick_s3[p].valid, sched_pack_pick_s3[p].cmd.name(),
                 {sched_pack_pick_s3[p].bg, sched_pack_pick_s3[p].ba}, pack_issue_s3[p].valid);
      end
    end
    if (init_done_count != list_cmd.size()) error("command list not completed");
    if (u_timing_mon.errors != 0) error($sformatf("%0d timing violations", u_timing_mon.errors));
    if (test_name == "withhold" && withheld == 0) error("no pick was withheld");
    if (test_name == "refresh" && refab_count < cycle / cfg.ref_interval - cfg.ref_postpone - 1) begin
      error($sformatf("only %0d REFab in %0d cycles", refab_count, cycle));
    end
    if (test_name == "refsb") begin
      if (refsb_count < 4 * (cycle / cfg.ref_interval - cfg.ref_postpone - 1)) begin
        error($sformatf("only %0d REFsb in %0d cycles", refsb_count, cycle));
      end
      if (cas_in_refsb == 0) error("no CAS to other banks while a same-bank refresh ran");
      $display("sched_tb: %0d REFsb, %0d CAS to other banks during tRFCsb", refsb_count,
               cas_in_refsb);
    end
    if (test_name == "rfm") begin
      if (rfm_raised == 0 || rfm_count + 1 < rfm_raised) begin
        error($sformatf("%0d RFM requested, %0d placed", rfm_raised, rfm_count));
      end
      $display("sched_tb: %0d RFM requested, %0d placed, %0d REFsb", rfm_raised, rfm_count,
               refsb_count);
    end
    if (test_name == "batch") begin
      if (owed_runs == 0) error("no write batch ended at its cap");
      $display("sched_tb: read share %0d.%01d%% (%0d RD, %0d WR), %0d write batches ended at the cap",
               rd_total * 100 / (rd_total + wr_total), rd_total * 1000 / (rd_total + wr_total) % 10,
               rd_total, wr_total, owed_runs);
    end
    if (test_name == "bgroup") begin
      // Four bank groups of ready hits keep one CAS per cycle going
      if (cas_count * 10 < (last_cas_cycle - first_cas_cycle) * 9) begin
        error($sformatf("%0d CAS in %0d cycles", cas_count, last_cas_cycle - first_cas_cycle));
      end
      $display("sched_tb: %0d CAS in %0d cycles", cas_count, last_cas_cycle - first_cas_cycle);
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
