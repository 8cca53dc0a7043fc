// Test-plan cover points, seen at the controller ports and, for the two-channel cases that
// the ports cannot show, at named signals inside cmb_ddrc
module cmb_cover
  import cmb_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned NumSc = 2,
    parameter int unsigned Channels = 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic          [NumPorts-1:0]               s_axi_awvalid,
    input logic          [NumPorts-1:0]               s_axi_awready,
    input logic          [NumPorts-1:0][ AxiLenW-1:0] s_axi_awlen,
    input logic          [NumPorts-1:0][         2:0] s_axi_awsize,
    input logic          [NumPorts-1:0][         1:0] s_axi_awburst,
    input logic          [NumPorts-1:0]               s_axi_wvalid,
    input logic          [NumPorts-1:0]               s_axi_wready,
    input logic          [NumPorts-1:0][AxiStrbW-1:0] s_axi_wstrb,
    input logic          [NumPorts-1:0]               s_axi_bvalid,
    input logic          [NumPorts-1:0]               s_axi_bready,
    input logic          [NumPorts-1:0][         1:0] s_axi_bresp,
    input logic          [NumPorts-1:0]               s_axi_arvalid,
    input logic          [NumPorts-1:0]               s_axi_arready,
    input logic          [NumPorts-1:0][ AxiLenW-1:0] s_axi_arlen,
    input logic          [NumPorts-1:0][         2:0] s_axi_arsize,
    input logic          [NumPorts-1:0][         1:0] s_axi_arburst,
    input logic          [NumPorts-1:0]               s_axi_rvalid,
    input logic          [NumPorts-1:0]               s_axi_rready,
    input logic          [NumPorts-1:0][         1:0] s_axi_rresp,
    input logic          [NumPorts-1:0]               s_axi_rlast,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pwrite,
    input logic          [  ApbAddrW-1:0]             paddr,
    input logic          [  ApbDataW-1:0]             pwdata,
    input logic          [ApbDataW/8-1:0]             pstrb,
    input logic                                       pready,
    input logic                                       pslverr,
    input cmb_slot_vec_t [   NumSc-1:0]               phy_slot,
    input logic          [   NumSc-1:0]               phy_rddata_valid,
    input logic          [Channels-1:0]               dram_reset_n
);

  localparam int unsigned OpenW = 16;
  localparam logic [2:0] FullSize = 3'd5;

  // Handshakes per port
  logic [NumPorts-1:0] aw_fire;
  logic [NumPorts-1:0] w_fire;
  logic [NumPorts-1:0] b_fire;
  logic [NumPorts-1:0] ar_fire;
  logic [NumPorts-1:0] r_last_fire;

  assign aw_fire = s_axi_awvalid & s_axi_awready;
  assign w_fire = s_axi_wvalid & s_axi_wready;
  assign b_fire = s_axi_bvalid & s_axi_bready;
  assign ar_fire = s_axi_arvalid & s_axi_arready;
  assign r_last_fire = s_axi_rvalid & s_axi_rready & s_axi_rlast;

  // Bursts open per port, to tell which port a read word can belong to
  logic [NumPorts-1:0][OpenW-1:0] rd_open_q;
  logic [NumPorts-1:0][OpenW-1:0] wr_open_q;
  logic [NumPorts-1:0]            rd_open;
  logic [NumPorts-1:0]            wr_open;

  for (genvar p = 0; p < NumPorts; p++) begin : g_open
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_open_q[p] <= '0;
        wr_open_q[p] <= '0;
      end else begin
        rd_open_q[p] <= rd_open_q[p] + OpenW'(ar_fire[p]) - OpenW'(r_last_fire[p]);
        wr_open_q[p] <= wr_open_q[p] + OpenW'(aw_fire[p]) - OpenW'(b_fire[p]);
      end
    end

    assign rd_open[p] = rd_open_q[p] != '0;
    assign wr_open[p] = wr_open_q[p] != '0;
  end

  // Events of the cycle, any port. Burst code 3 and sizes above 32 bytes are illegal on a
  // 256-bit port, so their bits get no cover point.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] aw_burst_seen;
  logic [3:0] ar_burst_seen;
  logic [7:0] aw_size_seen;
  logic [7:0] ar_size_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] wrap_len_seen;
  logic       narrow_write;
  logic       partial_strobe;
  logic       b_decerr;
  logic       r_decerr;
  logic       r_slverr;
  logic       r_stall;
  logic       b_stall;

  always_comb begin
    aw_burst_seen = '0;
    ar_burst_seen = '0;
    aw_size_seen = '0;
    ar_size_seen = '0;
    wrap_len_seen = '0;
    narrow_write = 1'b0;
    partial_strobe = 1'b0;
    b_decerr = 1'b0;
    r_decerr = 1'b0;
    r_slverr = 1'b0;
    r_stall = 1'b0;
    b_stall = 1'b0;
    for (int p = 0; p < int'(NumPorts); p++) begin
      if (aw_fire[p]) begin
        aw_burst_seen[s_axi_awburst[p]] = 1'b1;
        aw_size_seen[s_axi_awsize[p]]   = 1'b1;
        if (s_axi_awsize[p] != FullSize) narrow_write = 1'b1;
      end
      if (ar_fire[p]) begin
        ar_burst_seen[s_axi_arburst[p]] = 1'b1;
        ar_size_seen[s_axi_arsize[p]]   = 1'b1;
      end

      // WRAP bursts of 2, 4, 8 and 16 beats on either channel
      for (int k = 0; k < 4; k++) begin
        if (aw_fire[p] && s_axi_awburst[p] == BURST_WRAP && s_axi_awlen[p] == AxiLenW'((2 << k) - 1))
          wrap_len_seen[k] = 1'b1;
        if (ar_fire[p] && s_axi_arburst[p] == BURST_WRAP && s_axi_arlen[p] == AxiLenW'((2 << k) - 1))
          wrap_len_seen[k] = 1'b1;
      end

      if (w_fire[p] && s_axi_wstrb[p] != '1) partial_strobe = 1'b1;
      if (b_fire[p] && s_axi_bresp[p] == RESP_DECERR) b_decerr = 1'b1;
      if (s_axi_rvalid[p] && s_axi_rready[p] && s_axi_rresp[p] == RESP_DECERR) r_decerr = 1'b1;
      if (s_axi_rvalid[p] && s_axi_rready[p] && s_axi_rresp[p] == RESP_SLVERR) r_slverr = 1'b1;
      if (s_axi_rvalid[p] && !s_axi_rready[p]) r_stall = 1'b1;
      if (s_axi_bvalid[p] && !s_axi_bready[p]) b_stall = 1'b1;
    end
  end

  // Slots of the cycle, either subchannel
  logic refab_slot;
  logic wr_ap_slot;

  always_comb begin
    refab_slot = 1'b0;
    wr_ap_slot = 1'b0;
    for (int s = 0; s < int'(NumSc); s++) begin
      for (int k = 0; k < int'(SlotsPerCycle); k++) begin
        if (phy_slot[s][k].valid && phy_slot[s][k].cmd == CMD_REFAB) refab_slot = 1'b1;
        if (phy_slot[s][k].valid && phy_slot[s][k].cmd == CMD_WR && phy_slot[s][k].ap)
          wr_ap_slot = 1'b1;
      end
    end
  end

  // Every subchannel returns a read word while exactly one port has reads open and no port
  // waits for a B. The words can then only belong to that port, except for a patrol scrub
  // read, which the ports do not show.
  logic both_return_one_port;

  assign both_return_one_port = &phy_rddata_valid && $onehot(rd_open) && !(|wr_open);

  // Row-hammer fields as written
  logic       rh_write;
  logic [8:0] rh_rfm_thresh_q;
  logic [8:0] rh_ref_dec_q;
  logic [8:0] rh_rfm_dec_q;
  logic       rh_same_bank_q;

  assign rh_write = psel && penable && pwrite && pready && !pslverr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_rfm_thresh_q <= '0;
      rh_same_bank_q  <= 1'b0;
    end else if (rh_write && paddr == RegRowHammer0) begin
      if (pstrb[0]) rh_rfm_thresh_q[7:0] <= pwdata[7:0];
      if (pstrb[1]) rh_rfm_thresh_q[8] <= pwdata[8];
      if (pstrb[3]) rh_same_bank_q <= pwdata[31];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_ref_dec_q <= '0;
      rh_rfm_dec_q <= '0;
    end else if (rh_write && paddr == RegRowHammer1) begin
      if (pstrb[0]) rh_ref_dec_q[7:0] <= pwdata[7:0];
      if (pstrb[1]) rh_ref_dec_q[8] <= pwdata[8];
      if (pstrb[2]) rh_rfm_dec_q[7:0] <= pwdata[23:16];
      if (pstrb[3]) rh_rfm_dec_q[8] <= pwdata[24];
    end
  end

  logic [31:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 32'd1;
  end

  // Kept RFMSB name passing a lower index. Per subchannel, the activation counts follow the
  // slots, and an RFMSB to index h marks every lower index l that reached RFM_THRESH after h
  // did. The point is hit when the next command covering l is RFMSB l, so l was not held back
  // by an urgent refresh (that refresh would cover l first). The variants ask for a REFsb of
  // another index, or a PDE, between h reaching RFM_THRESH and RFMSB h. A reset restarts the
  // counts at 0, below the controller's own, which can hide the case but never fake it.
  logic [NumSc-1:0] kept_hit;
  logic [NumSc-1:0] kept_ref_hit;
  logic [NumSc-1:0] kept_pd_hit;

  for (genvar s = 0; s < NumSc; s++) begin : g_kept
    logic [NumBanks-1:0][8:0] count_q;
    logic [NumBanks-1:0][8:0] count_next;
    logic [3:0]               at_thresh;
    logic [3:0]               at_thresh_next;
    logic [3:0][31:0]         since_q;
    logic [3:0]               other_ref_q;
    logic [3:0]               other_ref_next;
    logic [3:0]               pde_q;
    logic [3:0]               pde_next;
    logic [3:0]               pass_q;
    logic [3:0]               pass_ref_q;
    logic [3:0]               pass_pd_q;
    logic [3:0]               pass_next;
    logic [3:0]               pass_ref_next;
    logic [3:0]               pass_pd_next;
    logic                     hit;
    logic                     ref_hit;
    logic                     pd_hit;

    always_comb begin
      count_next = count_q;
      other_ref_next = other_ref_q;
      pde_next = pde_q;
      pass_next = pass_q;
      pass_ref_next = pass_ref_q;
      pass_pd_next = pass_pd_q;
      hit = 1'b0;
      ref_hit = 1'b0;
      pd_hit = 1'b0;
      at_thresh = '0;
      for (int b = 0; b < int'(NumBanks); b++)
        if (rh_rfm_thresh_q != '0 && count_q[b] >= rh_rfm_thresh_q) at_thresh[b%4] = 1'b1;

      for (int k = 0; k < int'(SlotsPerCycle); k++) begin
        cmb_slot_t slot;
        slot = phy_slot[s][k];
        if (!slot.valid) continue;
        case (slot.cmd)
          CMD_ACT:
          if (count_next[{slot.bg, slot.ba}] != 9'd511)
            count_next[{slot.bg, slot.ba}] = count_next[{slot.bg, slot.ba}] + 9'd1;
          CMD_PDE: pde_next = '1;
          CMD_REFAB, CMD_RFMAB, CMD_REFSB, CMD_RFMSB: begin
            logic [8:0] dec;
            dec = (slot.cmd == CMD_REFAB || slot.cmd == CMD_REFSB) ? rh_ref_dec_q : rh_rfm_dec_q;
            for (int b = 0; b < int'(NumBanks); b++)
              if (slot.cmd == CMD_REFAB || slot.cmd == CMD_RFMAB || b % 4 == int'(slot.ba))
                count_next[b] = (count_next[b] > dec) ? count_next[b] - dec : 9'd0;

            // A lower index passed by this RFMSB, and the end of a pass
            if (slot.cmd == CMD_RFMSB && rh_same_bank_q)
              for (int l = 0; l < 4; l++)
                if (l < int'(slot.ba) && at_thresh[l] && since_q[l] > since_q[slot.ba]) begin
                  pass_next[l] = 1'b1;
                  pass_ref_next[l] = other_ref_q[slot.ba];
                  pass_pd_next[l] = pde_q[slot.ba];
                end
            for (int l = 0; l < 4; l++)
              if (pass_q[l] && (slot.cmd == CMD_REFAB || slot.cmd == CMD_RFMAB || l == int'(slot.ba))) begin
                if (slot.cmd == CMD_RFMSB) begin
                  hit = 1'b1;
                  ref_hit = ref_hit || pass_ref_q[l];
                  pd_hit = pd_hit || pass_pd_q[l];
                end
                pass_next[l] = 1'b0;
              end
            if (slot.cmd == CMD_REFSB)
              for (int i = 0; i < 4; i++) if (i != int'(slot.ba)) other_ref_next[i] = 1'b1;
          end
          default: ;
        endcase
      end

      at_thresh_next = '0;
      for (int b = 0; b < int'(NumBanks); b++)
        if (rh_rfm_thresh_q != '0 && count_next[b] >= rh_rfm_thresh_q) at_thresh_next[b%4] = 1'b1;
      for (int i = 0; i < 4; i++)
        if (at_thresh_next[i] && !at_thresh[i]) begin
          other_ref_next[i] = 1'b0;
          pde_next[i] = 1'b0;
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
        since_q <= '0;
        other_ref_q <= '0;
        pde_q <= '0;
        pass_q <= '0;
        pass_ref_q <= '0;
        pass_pd_q <= '0;
      end else begin
        count_q <= count_next;
        for (int i = 0; i < 4; i++) if (at_thresh_next[i] && !at_thresh[i]) since_q[i] <= cycle_q;
        other_ref_q <= other_ref_next;
        pde_q <= pde_next;
        pass_q <= pass_next;
        pass_ref_q <= pass_ref_next;
        pass_pd_q <= pass_pd_next;
      end
    end

    assign kept_hit[s] = hit;
    assign kept_ref_hit[s] = ref_hit;
    assign kept_pd_hit[s] = pd_hit;
  end

  // Burst types
  cov_aw_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) aw_burst_seen[BURST_FIXED]);
  cov_aw_incr :
  cover property (@(posedge clk) disable iff (!rst_n) aw_burst_seen[BURST_INCR]);
  cov_aw_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) aw_burst_seen[BURST_WRAP]);
  cov_ar_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) ar_burst_seen[BURST_FIXED]);
  cov_ar_incr :
  cover property (@(posedge clk) disable iff (!rst_n) ar_burst_seen[BURST_INCR]);
  cov_ar_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) ar_burst_seen[BURST_WRAP]);

  // Burst sizes, 1 to 32 bytes
  cov_aw_size_1 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[0]);
  cov_aw_size_2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[1]);
  cov_aw_size_4 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[2]);
  cov_aw_size_8 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[3]);
  cov_aw_size_16 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[4]);
  cov_aw_size_32 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_size_seen[5]);
  cov_ar_size_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[0]);
  cov_ar_size_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[1]);
  cov_ar_size_4 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[2]);
  cov_ar_size_8 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[3]);
  cov_ar_size_16 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[4]);
  cov_ar_size_32 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_size_seen[5]);

  // WRAP lengths
  cov_wrap_len_2 :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_len_seen[0]);
  cov_wrap_len_4 :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_len_seen[1]);
  cov_wrap_len_8 :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_len_seen[2]);
  cov_wrap_len_16 :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_len_seen[3]);

  // Writes
  cov_narrow_write :
  cover property (@(posedge clk) disable iff (!rst_n) narrow_write);
  cov_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) partial_strobe);

  // Error responses
  cov_b_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) b_decerr);
  cov_r_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) r_decerr);
  cov_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) r_slverr);

  // Return paths and backpressure
  cov_both_sc_one_port :
  cover property (@(posedge clk) disable iff (!rst_n) both_return_one_port);
  cov_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) r_stall);
  cov_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) b_stall);

  // Command slots
  cov_refab_slot :
  cover property (@(posedge clk) disable iff (!rst_n) refab_slot);
  cov_wr_ap_slot :
  cover property (@(posedge clk) disable iff (!rst_n) wr_ap_slot);

  // Row hammer
  cov_rfm_kept_lower :
  cover property (@(posedge clk) disable iff (!rst_n) |kept_hit);
  cov_rfm_kept_refsb :
  cover property (@(posedge clk) disable iff (!rst_n) |kept_ref_hit);
  cov_rfm_kept_pd :
  cover property (@(posedge clk) disable iff (!rst_n) |kept_pd_hit);

  // Two-channel cases, present in that build only. The port and cap signals are read through
  // hierarchical references into cmb_ddrc, because the ports do not show return bank writes,
  // return slots or the lines left in a cap window.
  if (Channels > 1) begin : g_dual
    localparam int unsigned ScW = $clog2(NumSc);

    logic [NumPorts-1:0] return_four;
    logic [NumPorts-1:0] outstanding_one_sc;
    logic [NumPorts-1:0] cap_rotation;
    logic                reset_pins_apart;
    logic [   NumSc-1:0] self_refresh_q;
    logic [   NumSc-1:0] self_refresh_next;

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      logic [            NumSc-1:0]          bank_write;
      logic [      ReturnSlots-1:0]          slot_busy;
      logic                                  alloc_fire;
      logic [      ReturnSlotW-1:0]          alloc_index;
      logic [              ScW-1:0]          alloc_sc;
      logic                                  alloc_out_of_range;
      logic [      ReturnSlots-1:0]          slot_sent_q;
      logic [      ReturnSlots-1:0][ScW-1:0] slot_sc_q;
      logic                                  slots_one_sc;
      logic [            NumSc-1:0]          waiting;
      logic                                  cap_on;
      int                                    lines_left;

      assign bank_write         = cmb_ddrc.g_port[p].u_axi_port.u_rd.bank_wr_en;
      assign slot_busy          = cmb_ddrc.g_port[p].u_axi_port.u_rd.slot_busy_q;
      assign alloc_fire         = cmb_ddrc.g_port[p].u_axi_port.u_rd.alloc_fire;
      assign alloc_index        = cmb_ddrc.g_port[p].u_axi_port.u_rd.alloc_idx;
      assign alloc_sc           = cmb_ddrc.g_port[p].u_axi_port.u_rd.run_sc;
      assign alloc_out_of_range = cmb_ddrc.g_port[p].u_axi_port.u_rd.run_out_of_range;

      // Every subchannel writes a line into this port's return banks
      assign return_four[p] = &bank_write;

      // Subchannel of each return slot, noted when the slot is taken. An out-of-range line
      // takes a slot but goes to no subchannel.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_sent_q <= '0;
          slot_sc_q   <= '0;
        end else if (alloc_fire) begin
          slot_sent_q[alloc_index] <= !alloc_out_of_range;
          slot_sc_q[alloc_index]   <= alloc_sc;
        end
      end

      // All 32 return slots busy with lines of one subchannel
      always_comb begin
        slots_one_sc = &slot_busy;
        for (int t = 0; t < int'(ReturnSlots); t++)
          if (!slot_sent_q[t] || slot_sc_q[t] != slot_sc_q[0]) slots_one_sc = 1'b0;
      end

      assign outstanding_one_sc[p] = slots_one_sc;

      // Lines left in the cap window against the subchannels the port has lines waiting for.
      // With fewer lines left than that, the rotation picks the arbiters that may grant.
      assign waiting = cmb_ddrc.port_arb_rd_valid[p] | cmb_ddrc.port_arb_wr_valid[p];
      assign cap_on = cmb_ddrc.u_bw_cap.window_on && (cmb_ddrc.regs_cfg.cap_lines[p] != '0);
      assign lines_left = int'(cmb_ddrc.regs_cfg.cap_lines[p]) - int'(cmb_ddrc.u_bw_cap.used_q[p]);
      assign cap_rotation[p] = cap_on && lines_left > 0 && lines_left < int'(NumSc) &&
          int'($countones(waiting)) > lines_left;
    end

    // Channel reset pins apart
    assign reset_pins_apart = |dram_reset_n && !(&dram_reset_n);

    // Self-refresh per subchannel, from SRE to SRX in the command slots
    always_comb begin
      self_refresh_next = self_refresh_q;
      for (int s = 0; s < int'(NumSc); s++) begin
        for (int k = 0; k < int'(SlotsPerCycle); k++) begin
          if (phy_slot[s][k].valid && phy_slot[s][k].cmd == CMD_SRE) self_refresh_next[s] = 1'b1;
          if (phy_slot[s][k].valid && phy_slot[s][k].cmd == CMD_SRX) self_refresh_next[s] = 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) self_refresh_q <= '0;
      else self_refresh_q <= self_refresh_next;
    end

    cov_dual_return_four :
    cover property (@(posedge clk) disable iff (!rst_n) |return_four);
    cov_dual_outstanding_32 :
    cover property (@(posedge clk) disable iff (!rst_n) |outstanding_one_sc);
    cov_dual_cap_rotate :
    cover property (@(posedge clk) disable iff (!rst_n) |cap_rotation);
    cov_dual_reset_pins_apart :
    cover property (@(posedge clk) disable iff (!rst_n) reset_pins_apart);
    cov_dual_self_refresh_both :
    cover property (@(posedge clk) disable iff (!rst_n) &self_refresh_q);
  end

endmodule

bind cmb_ddrc cmb_cover #(
    .NumPorts(NumPorts),
    .NumSc   (NumSc),
    .Channels(Channels)
) u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_awlen     (s_axi_awlen),
    .s_axi_awsize    (s_axi_awsize),
    .s_axi_awburst   (s_axi_awburst),
    .s_axi_wvalid    (s_axi_wvalid),
    .s_axi_wready    (s_axi_wready),
    .s_axi_wstrb     (s_axi_wstrb),
    .s_axi_bvalid    (s_axi_bvalid),
    .s_axi_bready    (s_axi_bready),
    .s_axi_bresp     (s_axi_bresp),
    .s_axi_arvalid   (s_axi_arvalid),
    .s_axi_arready   (s_axi_arready),
    .s_axi_arlen     (s_axi_arlen),
    .s_axi_arsize    (s_axi_arsize),
    .s_axi_arburst   (s_axi_arburst),
    .s_axi_rvalid    (s_axi_rvalid),
    .s_axi_rready    (s_axi_rready),
    .s_axi_rresp     (s_axi_rresp),
    .s_axi_rlast     (s_axi_rlast),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pready          (pready),
    .pslverr         (pslverr),
    .phy_slot        (phy_slot),
    .phy_rddata_valid(phy_rddata_valid),
    .dram_reset_n    (dram_reset_n)
);
