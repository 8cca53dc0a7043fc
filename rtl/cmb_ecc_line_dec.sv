// Line decoder: splits the registered PHY word into eight codewords, decodes
// them in parallel and registers the corrected line. The line status is the
// worst codeword status (poisoned over uncorrectable over corrected over clean),
// and the device is the failing device of the lowest corrected codeword.
module cmb_ecc_line_dec
  import cmb_pkg::*;
#(
    parameter bit EDGE = 1'b0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             phy_dec_valid,
    input  logic            [  PhyDataW-1:0] phy_dec_word,
    output logic                             dec_valid_q,
    output logic            [     LineW-1:0] dec_line_q,
    output cmb_ecc_status_e                  dec_status_q,
    output logic            [EccDeviceW-1:0] dec_device_q
);

  localparam int unsigned DqW = DramBeatW - EccSymW;
  localparam int unsigned Nibble = EccSymW / 2;
  localparam int unsigned DqBytes = DqW / EccSymW;
  localparam int unsigned CbDevice = DqBytes;

  logic [LineW-1:0] line;
  cmb_ecc_status_e [EccCodewords-1:0] cw_status;
  logic [EccCodewords-1:0][EccPosW-1:0] cw_position;
  logic [EccCodewords-1:0] cw_poisoned;
  logic [EccCodewords-1:0] cw_uncorrectable;
  logic [EccCodewords-1:0] cw_corrected;
  cmb_ecc_status_e line_status;
  logic [EccPosW-1:0] first_position;
  logic [EccPosW-1:0] data_offset;
  logic [EccDeviceW-1:0] line_device;

  for (genvar k = 0; k < EccCodewords; k++) begin : g_codeword
    logic [DramBeatW-1:0] beat_even;
    logic [DramBeatW-1:0] beat_odd;
    cmb_ecc_cw_t codeword;
    cmb_ecc_data_t data;

    assign beat_even = phy_dec_word[2*k*DramBeatW+:DramBeatW];
    assign beat_odd  = phy_dec_word[(2*k+1)*DramBeatW+:DramBeatW];

    // Symbols from the two beats
    if (EDGE) begin : g_x8
      assign codeword = {
        beat_odd[DqW-1:0], beat_even[DqW-1:0], beat_odd[DqW+:EccSymW], beat_even[DqW+:EccSymW]
      };
    end else begin : g_x4
      for (genvar d = 0; d < EccSyms; d++) begin : g_device
        localparam int unsigned Pos = (d < EccDataSyms) ? d + 2 : d - EccDataSyms;
        assign codeword[Pos] = {beat_odd[d*Nibble+:Nibble], beat_even[d*Nibble+:Nibble]};
      end
    end

    cmb_ecc_dec u_dec (
        .dec_codeword(codeword),
        .dec_data    (data),
        .dec_status  (cw_status[k]),
        .dec_position(cw_position[k])
    );

    // Corrected data symbols back to line bytes 8k to 8k+7
    for (genvar i = 0; i < EccDataSyms; i++) begin : g_data
      if (EDGE) begin : g_x8_line
        assign line[(k*EccDataSyms+i)*EccSymW+:EccSymW] = data[i];
      end else begin : g_x4_line
        assign line[2*k*DqW+i*Nibble+:Nibble] = data[i][Nibble-1:0];
        assign line[(2*k+1)*DqW+i*Nibble+:Nibble] = data[i][EccSymW-1:Nibble];
      end
    end

    assign cw_poisoned[k] = cw_status[k] == ECC_POISONED;
    assign cw_uncorrectable[k] = cw_status[k] == ECC_UNCORRECTABLE;
    assign cw_corrected[k] = cw_status[k] == ECC_CORRECTED;
  end

  // Worst codeword status
  always_comb begin
    if (|cw_poisoned) line_status = ECC_POISONED;
    else if (|cw_uncorrectable) line_status = ECC_UNCORRECTABLE;
    else if (|cw_corrected) line_status = ECC_CORRECTED;
    else line_status = ECC_CLEAN;
  end

  // Error position of the lowest corrected codeword
  always_comb begin
    first_position = '0;
    for (int k = EccCodewords - 1; k >= 0; k--) begin
      if (cw_corrected[k]) first_position = cw_position[k];
    end
  end

  // Position to device number, zero when no codeword was corrected
  assign data_offset = first_position - EccPosW'(2);

  always_comb begin
    if (!(|cw_corrected)) line_device = '0;
    else if (EDGE)
      line_device = (first_position < 2) ? EccDeviceW'(CbDevice) : EccDeviceW'(data_offset[1:0]);
    else if (first_position < 2)
      line_device = EccDeviceW'(first_position) + EccDeviceW'(EccDataSyms);
    else line_device = EccDeviceW'(data_offset);
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_valid_q <= 1'b0;
    else dec_valid_q <= phy_dec_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_status_q <= ECC_CLEAN;
      dec_device_q <= '0;
    end else if (phy_dec_valid) begin
      dec_status_q <= line_status;
      dec_device_q <= line_device;
    end
  end

  always_ff @(posedge clk) begin
    if (phy_dec_valid) dec_line_q <= line;
  end

endmodule
