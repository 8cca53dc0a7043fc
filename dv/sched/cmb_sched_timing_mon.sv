// DRAM command timing monitor on one subchannel's slots
module cmb_sched_timing_mon
  import cmb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input cmb_cfg_t      cfg,
    input cmb_slot_vec_t phy_slot,
    input logic          enable
);

  localparam longint Never = -100000;

  int unsigned errors;
  longint      cycle;

  // Per bank
  bit          bank_open [NumBanks];
  longint      close_at  [NumBanks];
  longint      act_at    [NumBanks];
  longint      rd_at     [NumBanks];
  longint      wr_at     [NumBanks];

  // Per bank group and subchannel
  longint      bg_act_at [   NumBg];
  longint      bg_rd_at  [   NumBg];
  longint      bg_wr_at  [   NumBg];
  longint      last_rd;
  longint      last_wr;
  longint      ref_at;
  longint      ref_sb_at [    1<<BaW];
  longint      act_window[       4];

  function automatic longint tim(int unsigned v);
    return longint'(v);
  endfunction

  task automatic fail(string what, longint t);
    errors++;
    if (errors <= 20) $display("timing: %s at tCK %0d (cycle %0d)", what, t, cycle);
  endtask

  task automatic need(bit ok, string what, longint t);
    if (!ok) fail(what, t);
  endtask

  task automatic reset_state();
    for (int b = 0; b < NumBanks; b++) begin
      bank_open[b] = 0;
      close_at[b]  = Never;
      act_at[b]    = Never;
      rd_at[b]     = Never;
      wr_at[b]     = Never;
    end
    for (int g = 0; g < NumBg; g++) begin
      bg_act_at[g] = Never;
      bg_rd_at[g]  = Never;
      bg_wr_at[g]  = Never;
    end
    for (int i = 0; i < 4; i++) act_window[i] = Never;
    last_rd = Never;
    last_wr = Never;
    ref_at  = Never;
    for (int a = 0; a < (1 << BaW); a++) ref_sb_at[a] = Never;
  endtask

  task automatic precharge(int b, longint t);
    need(t - act_at[b] >= tim(cfg.tim.ras), $sformatf("PRE bank %0d before tRAS", b), t);
    need(t - rd_at[b] >= tim(cfg.tim.rtp), $sformatf("PRE bank %0d before tRTP", b), t);
    need(t - wr_at[b] >= tim(cfg.tim.cwl) + 8 + tim(cfg.tim.wr), $sformatf(
         "PRE bank %0d before write recovery", b), t);
    if (bank_open[b]) close_at[b] = t;
    bank_open[b] = 0;
  endtask

  task automatic command(cmb_slot_t s, longint t);
    int b;
    int g;
    b = {s.bg, s.ba};
    g = int'(s.bg);
    case (s.cmd)
      CMD_ACT: begin
        need(!bank_open[b], $sformatf("ACT to open bank %0d", b), t);
        need(t - close_at[b] >= tim(cfg.tim.rp), $sformatf("ACT bank %0d before tRP", b), t);
        need(t - act_at[b] >= tim(cfg.tim.rc), $sformatf("ACT bank %0d before tRC", b), t);
        for (int o = 0; o < NumBg; o++) begin
          if (o == g) need(t - bg_act_at[o] >= tim(cfg.tim.rrd_l), "ACT before tRRD_L", t);
          else need(t - bg_act_at[o] >= tim(cfg.tim.rrd_s), "ACT before tRRD_S", t);
        end
        need(t - act_window[3] >= tim(cfg.tim.faw), "fifth ACT inside tFAW", t);
        need(t - ref_at >= tim(cfg.tim.rfc_ab), "ACT before tRFC", t);
        need(t - ref_sb_at[b%(1<<BaW)] >= tim(cfg.tim.rfc_sb), "ACT before tRFCsb", t);
        for (int i = 3; i > 0; i--) act_window[i] = act_window[i-1];
        act_window[0] = t;
        bank_open[b]  = 1;
        act_at[b]     = t;
        bg_act_at[g]  = t;
      end
      CMD_RD, CMD_WR: begin
        bit rd;
        rd = s.cmd == CMD_RD;
        need(bank_open[b], $sformatf("CAS to closed bank %0d", b), t);
        need(t - act_at[b] >= tim(cfg.tim.rcd), $sformatf("CAS bank %0d before tRCD", b), t);
        for (int o = 0; o < NumBg; o++) begin
          longint ccd;
          longint wtr;
          ccd = (o == g) ? tim(cfg.tim.ccd_l) : tim(cfg.tim.ccd_s);
          wtr = (o == g) ? tim(cfg.tim.wtr_l) : tim(cfg.tim.wtr_s);
          if (rd) begin
            need(t - bg_rd_at[o] >= ccd, "RD to RD before tCCD", t);
            need(t - bg_wr_at[o] >= tim(cfg.tim.cwl) + 8 + wtr, "WR to RD before tWTR", t);
          end else begin
            need(t - bg_wr_at[o] >= ccd, "WR to WR before tCCD", t);
          end
        end
        if (!rd) need(t - last_rd >= tim(cfg.tim.rtw), "RD to WR before tRTW", t);
        if (rd) begin
          rd_at[b]    = t;
          bg_rd_at[g] = t;
          last_rd     = t;
        end else begin
          wr_at[b]    = t;
          bg_wr_at[g] = t;
          last_wr     = t;
        end
        if (s.ap) begin
          longint done;
          done = rd ? t + tim(cfg.tim.rtp) : t + tim(cfg.tim.cwl) + 8 + tim(cfg.tim.wr);
          if (done < act_at[b] + tim(cfg.tim.ras)) done = act_at[b] + tim(cfg.tim.ras);
          bank_open[b] = 0;
          close_at[b]  = done;
        end
      end
      CMD_PRE: precharge(b, t);
      CMD_PREA: for (int i = 0; i < NumBanks; i++) if (bank_open[i]) precharge(i, t);
      CMD_REFAB, CMD_RFMAB: begin
        for (int i = 0; i < NumBanks; i++) begin
          need(!bank_open[i], $sformatf("%s with bank %0d open", s.cmd.name(), i), t);
          need(t - close_at[i] >= tim(cfg.tim.rp), $sformatf("%s before tRP of bank %0d", s.cmd.name(), i), t);
        end
        need(t - ref_at >= tim(cfg.tim.rfc_ab), "all-bank refresh before tRFC", t);
        for (int a = 0; a < (1 << BaW); a++) need(t - ref_sb_at[a] >= tim(cfg.tim.rfc_sb), "all-bank refresh before tRFCsb", t);
        ref_at = t;
      end
      CMD_REFSB, CMD_RFMSB: begin
        for (int i = 0; i < NumBanks; i++) begin
          if (i % (1 << BaW) == int'(s.ba)) begin
            need(!bank_open[i], $sformatf("%s with bank %0d open", s.cmd.name(), i), t);
            need(t - close_at[i] >= tim(cfg.tim.rp), $sformatf("%s before tRP of bank %0d", s.cmd.name(), i), t);
          end
        end
        need(t - ref_at >= tim(cfg.tim.rfc_ab), "same-bank refresh before tRFC", t);
        need(t - ref_sb_at[s.ba] >= tim(cfg.tim.rfc_sb), "same-bank refresh before tRFCsb", t);
        ref_sb_at[s.ba] = t;
      end
      CMD_MRW, CMD_MPC: ;
      default: fail($sformatf("unexpected command %s", s.cmd.name()), t);
    endcase
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      reset_state();
    end else begin
      cycle <= cycle + 1;
      if (enable) begin
        int busy_until;
        busy_until = 0;
        for (int k = 0; k < SlotsPerCycle; k++) begin
          if (phy_slot[k].valid) begin
            int occ;
            occ = int'(cfg.occ[phy_slot[k].cmd]);
            if (occ == 0) occ = 1;
            if (k < busy_until) fail("command inside another's slots", 8 * cycle + k);
            if (k + occ > SlotsPerCycle) fail("command straddles cycles", 8 * cycle + k);
            busy_until = k + occ;
            command(phy_slot[k], 8 * cycle + longint'(k));
          end
        end
      end
    end
  end

endmodule
