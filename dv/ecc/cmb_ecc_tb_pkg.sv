// Vector readers, scoreboard and environment of the ECC testbench
package cmb_ecc_tb_pkg;
  import cmb_pkg::*;

  localparam int unsigned NumClasses = 14;
  localparam int unsigned MaxCycles = 200000;

  class ecc_scoreboard;
    int passed;
    int failed;
    int group_passed[string];
    int group_failed[string];

    function void record(string group, bit ok, string detail);
      if (!group_passed.exists(group)) begin
        group_passed[group] = 0;
        group_failed[group] = 0;
      end
      if (ok) begin
        passed++;
        group_passed[group]++;
      end else begin
        failed++;
        group_failed[group]++;
        if (failed <= 20) $display("MISMATCH [%s] %s", group, detail);
      end
    endfunction

    function void report();
      foreach (group_passed[group]) begin
        $display("  %-28s %0d passed, %0d failed", group, group_passed[group], group_failed[group]);
      end
    endfunction
  endclass

  // Opens a vector file and skips its comment lines
  class ecc_vector_file;
    int fd;
    string path;

    function new(string path);
      int c;
      string skipped;
      this.path = path;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      forever begin
        c = $fgetc(fd);
        if (c != "#") break;
        void'($fgets(skipped, fd));
      end
      void'($ungetc(c, fd));
    endfunction

    // A record that does not parse stops the loop early, which is an error too
    function void close(int rows);
      if (rows == 0 || !$feof(fd)) $fatal(1, "%s: stopped after %0d records", path, rows);
      $fclose(fd);
    endfunction
  endclass

  class ecc_dec_item;
    int                  cls;
    bit                  edge_map;
    logic [PhyDataW-1:0] word;
    logic [   LineW-1:0] line;
    int                  status;
    int                  device;
  endclass

  class ecc_env;
    virtual cmb_ecc_tb_if vif;
    ecc_scoreboard sb;
    string case_dir;
    string class_name[NumClasses];
    ecc_dec_item pending[2][$];

    function new(virtual cmb_ecc_tb_if vif, string case_dir);
      this.vif = vif;
      this.case_dir = case_dir;
      sb = new();
      class_name = '{
          "dec clean",
          "dec single symbol",
          "dec x4 device",
          "dec double symbol",
          "dec aliased double",
          "dec singles in two cws",
          "dec poison",
          "dec poison, x4 device",
          "dec poison, single symbol",
          "dec x8 device",
          "dec poison, x8 device",
          "dec random mixed",
          "dec singles at one position",
          "dec singles at two positions"
      };
    endfunction

    // Codeword decoder, and the encoder on every clean codeword
    task automatic run_codewords();
      ecc_vector_file file = new({case_dir, "/ecc_codeword.txt"});
      cmb_ecc_cw_t codeword;
      cmb_ecc_data_t data;
      int status;
      int position;
      int rows = 0;
      while ($fscanf(
          file.fd, "%h %h %d %d\n", codeword, data, status, position
      ) == 4) begin
        rows++;
        vif.cw_dec_codeword = codeword;
        vif.cw_enc_data = codeword[EccSyms-1:2];
        #1;
        sb.record("codeword decoder",
                  vif.cw_dec_data === data && vif.cw_dec_status === cmb_ecc_status_e'(status) &&
                  vif.cw_dec_position === EccPosW'(position),
                  $sformatf(
                  "cw %h: data %h status %0d position %0d, expected %h %0d %0d",
                  codeword,
                  vif.cw_dec_data,
                  vif.cw_dec_status,
                  vif.cw_dec_position,
                  data,
                  status,
                  position
                  ));
        if (status == int'(ECC_CLEAN)) begin
          sb.record("codeword encoder", vif.cw_enc_codeword === codeword, $sformatf(
                    "data %h: %h, expected %h", vif.cw_enc_data, vif.cw_enc_codeword, codeword));
        end
      end
      file.close(rows);
    endtask

    task automatic run_line_encoder();
      ecc_vector_file file = new({case_dir, "/ecc_line_enc.txt"});
      int edge_map;
      int poison;
      logic [LineW-1:0] line;
      logic [PhyDataW-1:0] word;
      int rows = 0;
      while ($fscanf(
          file.fd, "%d %d %h %h\n", edge_map, poison, line, word
      ) == 4) begin
        rows++;
        vif.enc_line[edge_map]   = line;
        vif.enc_poison[edge_map] = poison[0];
        #1;
        sb.record(edge_map != 0 ? "line encoder x8" : "line encoder x4",
                  vif.enc_word[edge_map] === word, $sformatf(
                  "edge %0d poison %0d line %h: word %h, expected %h",
                  edge_map,
                  poison,
                  line,
                  vif.enc_word[edge_map],
                  word
                  ));
      end
      file.close(rows);
    endtask

    // Decoded lines are compared in the cycle after their word went in
    task automatic check_outputs();
      forever begin
        @(posedge vif.clk);
        #1;
        for (int m = 0; m < 2; m++) begin
          if (vif.dec_out_valid[m]) begin
            ecc_dec_item item;
            if (pending[m].size() == 0) begin
              sb.record("line decoder protocol", 1'b0, $sformatf("unexpected line on mapping %0d", m
                        ));
              continue;
            end
            item = pending[m].pop_front();
            sb.record(class_name[item.cls],
                      vif.dec_out_line[m] === item.line &&
                      vif.dec_out_status[m] === cmb_ecc_status_e'(item.status) &&
                      vif.dec_out_device[m] === EccDeviceW'(item.device),
                      $sformatf(
                      "edge %0d word %h: status %0d device %0d line %h, expected %0d %0d %h",
                      m,
                      item.word,
                      vif.dec_out_status[m],
                      vif.dec_out_device[m],
                      vif.dec_out_line[m],
                      item.status,
                      item.device,
                      item.line
                      ));
          end
        end
      end
    endtask

    // Vectors are driven back to back with occasional idle cycles, and a
    // reset is applied once the decoders are idle halfway through the file.
    task automatic run_line_decoder();
      ecc_vector_file file = new({case_dir, "/ecc_line_dec.txt"});
      ecc_dec_item items[$];
      ecc_dec_item item;
      int edge_map;
      fork
        check_outputs();
      join_none
      forever begin
        item = new();
        if ($fscanf(
                file.fd,
                "%d %d %h %h %d %d\n",
                item.cls,
                edge_map,
                item.word,
                item.line,
                item.status,
                item.device
            ) != 6)
          break;
        if (item.cls < 0 || item.cls >= NumClasses) $fatal(1, "unknown vector class %0d", item.cls);
        item.edge_map = edge_map[0];
        items.push_back(item);
      end
      file.close(items.size());

      foreach (items[n]) begin
        @(negedge vif.clk);
        while ($urandom_range(
            7
        ) == 0) begin
          vif.dec_in_valid = '0;
          @(negedge vif.clk);
        end
        if (n == items.size() / 2) apply_reset();
        vif.dec_in_valid = '0;
        vif.dec_in_valid[items[n].edge_map] = 1'b1;
        vif.dec_in_word[items[n].edge_map] = items[n].word;
        pending[items[n].edge_map].push_back(items[n]);
      end
      @(negedge vif.clk);
      vif.dec_in_valid = '0;
      repeat (3) @(negedge vif.clk);
      sb.record("line decoder protocol", pending[0].size() == 0 && pending[1].size() == 0,
                $sformatf("%0d lines never left the decoders", pending[0].size() + pending[1].size()
                ));
    endtask

    // Reset with valid words at the inputs, which must not come out
    task automatic apply_reset();
      bit quiet = pending[0].size() == 0 && pending[1].size() == 0;
      vif.rst_n = 1'b0;
      vif.dec_in_valid = 2'b11;
      repeat (3) begin
        @(negedge vif.clk);
        quiet &= vif.dec_out_valid == '0;
      end
      vif.rst_n = 1'b1;
      vif.dec_in_valid = '0;
      @(negedge vif.clk);
      quiet &= vif.dec_out_valid == '0;
      sb.record("line decoder reset", quiet, "valid line during or right after reset");
    endtask
  endclass
endpackage
