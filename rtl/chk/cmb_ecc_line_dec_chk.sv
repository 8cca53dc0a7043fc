// Invariants of the line decoder's outputs
module cmb_ecc_line_dec_chk
  import cmb_pkg::*;
#(
    parameter bit EDGE = 1'b0
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               phy_dec_valid,
    input logic                               dec_valid_s1,
    input cmb_ecc_status_e                    dec_status_s1,
    input logic            [  EccDeviceW-1:0] dec_device_s1,
    input logic            [EccCodewords-1:0] cw_corrected,
    input logic            [EccCodewords-1:0] cw_uncorrectable
);

  localparam int unsigned Devices = EDGE ? 5 : EccSyms;

  // disable iff samples the asynchronous reset, which is the intent in a checker
  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) phy_dec_valid |=> dec_valid_s1)
  else $error("decoded line lost");

  assert property (@(posedge clk) disable iff (!rst_n) !phy_dec_valid |=> !dec_valid_s1)
  else $error("decoded line without a PHY word");

  assert property (@(posedge clk) disable iff (!rst_n) dec_valid_s1 |-> !$isunknown(dec_status_s1))
  else $error("unknown line status");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid_s1 |-> dec_device_s1 < EccDeviceW'(Devices))
  else $error("device %0d does not exist", dec_device_s1);

  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid_s1 && dec_status_s1 == ECC_CLEAN |-> dec_device_s1 == '0)
  else $error("device reported on a clean line");

  // Checked from the second clock of a reset on. A register that starts with
  // a random value and sees no reset edge at time zero is cleared by the
  // first clock only.
  logic in_reset_q;
  initial in_reset_q = 1'b0;
  always @(posedge clk) in_reset_q <= !rst_n;

  assert property (@(posedge clk) in_reset_q && !rst_n |-> !dec_valid_s1)
  else $error("valid line during reset");

  // A corrected line has a corrected codeword, and a line with one has a result
  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid_s1 && dec_status_s1 == ECC_CORRECTED |-> |cw_corrected)
  else $error("line corrected without a corrected codeword");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid_s1 && (|cw_corrected) |-> dec_status_s1 != ECC_CLEAN)
  else $error("corrected codeword on a clean line");

  // Only the line check of the server build makes a line uncorrectable without
  // an uncorrectable codeword, and it needs two corrected codewords.
  if (EDGE) begin : g_edge
    assert property (@(posedge clk) disable iff (!rst_n)
                     dec_valid_s1 && dec_status_s1 == ECC_UNCORRECTABLE |-> |cw_uncorrectable)
    else $error("line uncorrectable without an uncorrectable codeword");
  end else begin : g_server
    logic several_corrected;
    assign several_corrected = !$onehot0(cw_corrected);

    assert property (@(posedge clk) disable iff (!rst_n)
                     dec_valid_s1 && dec_status_s1 == ECC_UNCORRECTABLE && !(|cw_uncorrectable) |->
                     several_corrected)
    else $error("line uncorrectable without cause");
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cmb_ecc_line_dec cmb_ecc_line_dec_chk #(
    .EDGE(EDGE)
) u_cmb_ecc_line_dec_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .phy_dec_valid   (phy_dec_valid),
    .dec_valid_s1    (dec_valid_s1),
    .dec_status_s1   (dec_status_s1),
    .dec_device_s1   (dec_device_s1),
    .cw_corrected    (cw_corrected),
    .cw_uncorrectable(cw_uncorrectable)
);
