// Line decoder: registers the PHY word, splits it into eight codewords and
// decodes them in the next cycle. The line status is the worst codeword status
// (poisoned over uncorrectable over corrected over clean). In the server build a
// line whose corrected codewords name different positions is uncorrectable,
// because a failed x4 device hits one position in every codeword. The edge
// build reports the device of the lowest corrected codeword.
module cmb_ecc_line_dec
  import cmb_pkg::*;
#(
    parameter bit EDGE = 1'b0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             phy_dec_valid,
    input  logic            [  PhyDataW-1:0] phy_dec_word,
    output logic                             dec_valid_s1,
    output logic            [     LineW-1:0] dec_line_s1,
    output cmb_ecc_status_e                  dec_status_s1,
    output logic            [EccDeviceW-1:0] dec_device_s1
);

  localparam int unsigned DqW = DramBeatW - EccSymW;
  localparam int unsigned Nibble = EccSymW / 2;
  localparam int unsigned DqBytes = DqW / EccSymW;
  localparam int unsigned CbDevice = DqBytes;

  logic [PhyDataW-1:0] word_q;
  logic [LineW-1:0] line;
  cmb_ecc_status_e [EccCodewords-1:0] cw_status;
  logic [EccCodewords-1:0][EccPosW-1:0] cw_position;
  logic [EccCodewords-1:0] cw_poisoned;
  logic [EccCodewords-1:0] cw_uncorrectable;
  logic [EccCodewords-1:0] cw_corrected;
  logic position_mismatch;
  logic [EccPosW-1:0] line_position;
  logic [EccPosW-1:0] data_offset;

  // Input register
  // The word is loaded in every cycle, because an enable would cost a mux per
  // bit and dec_valid_s1 tells the users which cycles hold a word.
  always_ff @(posedge clk) begin
    word_q <= phy_dec_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_valid_s1 <= 1'b0;
    else dec_valid_s1 <= phy_dec_valid;
  end

  for (genvar k = 0; k < EccCodewords; k++) begin : g_codeword
    logic [DramBeatW-1:0] beat_even;
    logic [DramBeatW-1:0] beat_odd;
    cmb_ecc_cw_t codeword;
    cmb_ecc_data_t data;

    assign beat_even = word_q[2*k*DramBeatW+:DramBeatW];
    assign beat_odd  = word_q[(2*k+1)*DramBeatW+:DramBeatW];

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

  // Error position of the line
  if (EDGE) begin : g_first
    // Lowest corrected codeword
    always_comb begin
      line_position = '0;
      for (int k = EccCodewords - 1; k >= 0; k--) begin
        if (cw_corrected[k]) line_position = cw_position[k];
      end
    end

    assign position_mismatch = 1'b0;
  end else begin : g_common
    // Every corrected codeword at one position: per bit, OR and AND agree
    logic [EccPosW-1:0] position_any;
    logic [EccPosW-1:0] position_all;

    always_comb begin
      position_any = '0;
      position_all = '1;
      for (int k = 0; k < EccCodewords; k++) begin
        if (cw_corrected[k]) begin
          position_any |= cw_position[k];
          position_all &= cw_position[k];
        end
      end
    end

    assign line_position = position_any;
    assign position_mismatch = (|cw_corrected) && (|(position_any ^ position_all));
  end

  // Worst codeword status
  always_comb begin
    if (|cw_poisoned) dec_status_s1 = ECC_POISONED;
    else if ((|cw_uncorrectable) || position_mismatch) dec_status_s1 = ECC_UNCORRECTABLE;
    else if (|cw_corrected) dec_status_s1 = ECC_CORRECTED;
    else dec_status_s1 = ECC_CLEAN;
  end

  // Position to device number, zero unless the line is corrected
  assign data_offset = line_position - EccPosW'(2);

  always_comb begin
    if (dec_status_s1 != ECC_CORRECTED) dec_device_s1 = '0;
    else if (EDGE)
      dec_device_s1 = (line_position < 2) ? EccDeviceW'(CbDevice) : EccDeviceW'(data_offset[1:0]);
    else if (line_position < 2)
      dec_device_s1 = EccDeviceW'(line_position) + EccDeviceW'(EccDataSyms);
    else dec_device_s1 = EccDeviceW'(data_offset);
  end

  assign dec_line_s1 = line;

endmodule
