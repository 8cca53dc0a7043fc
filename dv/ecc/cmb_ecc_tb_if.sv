// Signals between the ECC testbench classes and the units under test
interface cmb_ecc_tb_if
  import cmb_pkg::*;
(
    input logic clk
);
  logic                                          rst_n;

  // Codeword encoder and decoder
  cmb_ecc_data_t                                 cw_enc_data;
  cmb_ecc_cw_t                                   cw_enc_codeword;
  cmb_ecc_cw_t                                   cw_dec_codeword;
  cmb_ecc_data_t                                 cw_dec_data;
  cmb_ecc_status_e                               cw_dec_status;
  logic            [EccPosW-1:0]                 cw_dec_position;

  // Line encoders, index 0 is the x4 mapping and index 1 the x8 mapping
  logic            [        1:0][     LineW-1:0] enc_line;
  logic            [        1:0]                 enc_poison;
  logic            [        1:0][  PhyDataW-1:0] enc_word;

  // Line decoders
  logic            [        1:0]                 dec_in_valid;
  logic            [        1:0][  PhyDataW-1:0] dec_in_word;
  logic            [        1:0]                 dec_out_valid;
  logic            [        1:0][     LineW-1:0] dec_out_line;
  cmb_ecc_status_e [        1:0]                 dec_out_status;
  logic            [        1:0][EccDeviceW-1:0] dec_out_device;
endinterface
