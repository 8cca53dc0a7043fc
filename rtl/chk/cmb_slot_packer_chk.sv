// Assertions of the slot packer
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_slot_packer_chk
  import cmb_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic          [NumCmdCodes-1:0][         OccW-1:0] occ,
    input cmb_slot_t     [   NumPicks-1:0]                    sched_pack_pick_s3,
    input logic          [   NumPicks-1:0][SlotsPerCycle-1:0] timing_pack_legal_s3,
    input cmb_issue_t    [   NumPicks-1:0]                    pack_issue_s3,
    input cmb_slot_vec_t                                      phy_slot_q
);

  typedef logic [SlotsPerCycle-1:0] slot_mask_t;

  // Slots each placed command occupies
  slot_mask_t [     NumPicks-1:0]      issue_span;
  logic       [     NumPicks-1:0][4:0] issue_end;
  logic       [     NumPicks-1:0]      issue_power;
  logic       [SlotsPerCycle-1:0]      slot_d;

  always_comb begin
    slot_d = '0;
    for (int i = 0; i < NumPicks; i++) begin
      cmb_cmd_e            cmd;
      logic     [OccW-1:0] span;
      cmd  = pack_issue_s3[i].cmd;
      span = (int'(cmd) < NumCmdCodes) ? occ[cmd] : '0;
      if (span == '0) span = OccW'(1);
      issue_end[i]  = 5'(pack_issue_s3[i].slot) + 5'(span);
      issue_span[i] = '0;
      for (int k = 0; k < SlotsPerCycle; k++) begin
        issue_span[i][k] = pack_issue_s3[i].valid && (5'(k) >= 5'(pack_issue_s3[i].slot)) &&
            (5'(k) < issue_end[i]);
      end
      issue_power[i] = pack_issue_s3[i].valid &&
          ((cmd == CMD_SRE) || (cmd == CMD_SRX) || (cmd == CMD_PDE) || (cmd == CMD_PDX));
      if (pack_issue_s3[i].valid) slot_d[pack_issue_s3[i].slot] = 1'b1;
    end
  end

  // Picks 0 to 2 hold a RD or WR, an ACT and a PRE, or nothing with every field
  // zero, and a bank command on the maintenance pick comes only while the pick of
  // its kind is empty. The engine's lookups and the report's early fields rely on
  // these.
  cmb_cmd_e cas_cmd;
  cmb_cmd_e act_cmd;
  cmb_cmd_e pre_cmd;
  cmb_cmd_e maint_cmd;

  assign cas_cmd   = sched_pack_pick_s3[PICK_CAS].cmd;
  assign act_cmd   = sched_pack_pick_s3[PICK_ACT].cmd;
  assign pre_cmd   = sched_pack_pick_s3[PICK_PRE].cmd;
  assign maint_cmd = sched_pack_pick_s3[PICK_MAINT].cmd;

  a_cas_pick_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_cmd inside {CMD_NOP, CMD_RD, CMD_WR});
  a_act_pick_kind :
  assert property (@(posedge clk) disable iff (!rst_n) act_cmd inside {CMD_NOP, CMD_ACT});
  a_pre_pick_kind :
  assert property (@(posedge clk) disable iff (!rst_n) pre_cmd inside {CMD_NOP, CMD_PRE});
  for (genvar p = 0; p < PICK_MAINT; p++) begin : g_empty
    a_empty_pick_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sched_pack_pick_s3[p].cmd == CMD_NOP) |->
        ((sched_pack_pick_s3[p].bg == '0) && (sched_pack_pick_s3[p].ba == '0) &&
         (sched_pack_pick_s3[p].addr == '0)));
  end

  a_maint_cas_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (maint_cmd inside {CMD_RD, CMD_WR}) |-> (cas_cmd == CMD_NOP));
  a_maint_act_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (maint_cmd == CMD_ACT) |-> (act_cmd == CMD_NOP));
  a_maint_pre_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (maint_cmd inside {CMD_PRE, CMD_PREA, CMD_PRESB}) |-> (pre_cmd == CMD_NOP));

  for (genvar i = 0; i < NumPicks; i++) begin : g_pick
    a_issue_is_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_issue_s3[i].valid |->
        (sched_pack_pick_s3[i].valid && (pack_issue_s3[i].cmd == sched_pack_pick_s3[i].cmd) &&
         (pack_issue_s3[i].bg == sched_pack_pick_s3[i].bg) &&
         (pack_issue_s3[i].ba == sched_pack_pick_s3[i].ba)));
    a_legal_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_issue_s3[i].valid |-> timing_pack_legal_s3[i][pack_issue_s3[i].slot]);
    a_inside_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_issue_s3[i].valid |-> (issue_end[i] <= 5'(SlotsPerCycle)));
    a_power_alone :
    assert property (@(posedge clk) disable iff (!rst_n) issue_power[i] |-> $onehot(
        {
          pack_issue_s3[3].valid,
          pack_issue_s3[2].valid,
          pack_issue_s3[1].valid,
          pack_issue_s3[0].valid
        }
    ));
    a_slot_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_issue_s3[i].valid |=>
        (phy_slot_q[$past(
        pack_issue_s3[i].slot
    )] == $past(
        sched_pack_pick_s3[i]
    )));

    for (genvar j = i + 1; j < NumPicks; j++) begin : g_other
      a_no_overlap :
      assert property (@(posedge clk) disable iff (!rst_n) (issue_span[i] & issue_span[j]) == '0);
    end
  end

  // Nothing but the placed commands reaches the PHY
  for (genvar k = 0; k < SlotsPerCycle; k++) begin : g_slot
    a_slot_valid :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (phy_slot_q[k].valid == $past(
        slot_d[k]
    )));
  end

  // Every slot is empty while reset is asserted
  logic [SlotsPerCycle-1:0] slot_q_valid;

  always_comb begin
    for (int k = 0; k < SlotsPerCycle; k++) slot_q_valid[k] = phy_slot_q[k].valid;
  end

  a_reset_empty :
  assert property (@(posedge clk) disable iff (rst_n) slot_q_valid == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind cmb_slot_packer cmb_slot_packer_chk u_slot_packer_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .occ                 (occ_q),
    .sched_pack_pick_s3  (sched_pack_pick_s3),
    .timing_pack_legal_s3(timing_pack_legal_s3),
    .pack_issue_s3       (pack_issue_s3),
    .phy_slot_q          (phy_slot_q)
);
