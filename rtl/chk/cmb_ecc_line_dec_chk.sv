// Output register invariants of the line decoder
module cmb_ecc_line_dec_chk
  import cmb_pkg::*;
#(
    parameter bit EDGE = 1'b0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             phy_dec_valid,
    input logic                             dec_valid_q,
    input cmb_ecc_status_e                  dec_status_q,
    input logic            [EccDeviceW-1:0] dec_device_q
);

  localparam int unsigned Devices = EDGE ? 5 : EccSyms;

  // disable iff samples the asynchronous reset, which is the intent in a checker
  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) phy_dec_valid |=> dec_valid_q)
  else $error("decoded line lost");

  assert property (@(posedge clk) disable iff (!rst_n) !phy_dec_valid |=> !dec_valid_q)
  else $error("decoded line without a PHY word");

  assert property (@(posedge clk) disable iff (!rst_n) dec_valid_q |-> !$isunknown(dec_status_q))
  else $error("unknown line status");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid_q |-> dec_device_q < EccDeviceW'(Devices))
  else $error("device %0d does not exist", dec_device_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid_q && dec_status_q == ECC_CLEAN |-> dec_device_q == '0)
  else $error("device reported on a clean line");

  assert property (@(posedge clk) !rst_n |-> !dec_valid_q)
  else $error("valid line during reset");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cmb_ecc_line_dec cmb_ecc_line_dec_chk #(
    .EDGE(EDGE)
) u_cmb_ecc_line_dec_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .phy_dec_valid(phy_dec_valid),
    .dec_valid_q  (dec_valid_q),
    .dec_status_q (dec_status_q),
    .dec_device_q (dec_device_q)
);
