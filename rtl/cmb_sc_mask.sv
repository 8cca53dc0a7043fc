// Subchannel masks of one port. Bit b of a line's subchannel index is the
// parity of the line address bits under mask b, which folds the selected bit
// and the row bits of the XOR hash into one vector. Mask 0 gives the
// subchannel bit and, with two channels, mask 1 the channel bit, so the index
// is 2 * channel + subchannel. The masks are built one row bit per cycle after
// traffic is enabled, and the port holds AR and AW until they are complete.
// The map may change only while traffic is off and the block is idle, so the
// masks are rebuilt only then and stay exact for the lines of bursts that
// finish after traffic was disabled.
module cmb_sc_mask
  import cmb_pkg::*;
#(
    parameter  int unsigned Channels = 1,
    localparam int unsigned IndexW   = (Channels > 1) ? 2 : 1
) (
    input logic     clk,
    input logic     rst_n,
    input logic     port_idle,
    // Only the subchannel and channel fields of the map and the traffic enable are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmb_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [IndexW-1:0][LineAddrW-1:0] sc_mask,
    output logic                             traffic_ready
);

  localparam int unsigned StepW = $clog2(RowW);

  // Select values past the line address give no bit
  function automatic logic [LineAddrW-1:0] line_bit(logic [MapSelW-1:0] sel);
    logic [LineAddrW-1:0] decoded;
    for (int unsigned i = 0; i < LineAddrW; i++) begin
      decoded[i] = sel == MapSelW'(i);
    end
    return decoded;
  endfunction

  logic [StepW-1:0] step_q;
  logic             ready_q;

  // Traffic off and port idle: restart from the selected bit. Traffic on:
  // fold one row bit into the masks per cycle until every row bit has been
  // seen. Traffic off with work still held keeps the finished masks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q  <= '0;
      ready_q <= 1'b0;
    end else if (!cfg.traffic_enable && port_idle) begin
      step_q  <= '0;
      ready_q <= 1'b0;
    end else if (cfg.traffic_enable && !ready_q) begin
      if (step_q == StepW'(RowW - 1)) begin
        ready_q <= 1'b1;
      end else begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < IndexW; b++) begin : g_mask
    logic [  MapSelW-1:0] base_sel;
    logic [     RowW-1:0] row_xor;
    logic [LineAddrW-1:0] mask_q;

    if (b == 0) begin : g_sc
      assign base_sel = cfg.map.sc_sel;
      assign row_xor  = cfg.map.sc_xor;
    end else begin : g_ch
      assign base_sel = cfg.map.ch_sel;
      assign row_xor  = cfg.map.ch_xor;
    end

    // The mask is data. It is loaded while traffic is off and the port is
    // idle, which holds after reset before any burst can read it.
    always_ff @(posedge clk) begin
      if (!cfg.traffic_enable && port_idle) begin
        mask_q <= line_bit(base_sel);
      end else if (cfg.traffic_enable && !ready_q && row_xor[step_q]) begin
        mask_q <= mask_q ^ line_bit(cfg.map.row_sel[step_q]);
      end
    end

    assign sc_mask[b] = mask_q;
  end

  assign traffic_ready = ready_q && cfg.traffic_enable;

endmodule
