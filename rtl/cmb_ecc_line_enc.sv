// Line encoder: eight RS(10,8) codewords placed on the 640-bit PHY word. The
// EDGE parameter selects the x8 grouping of wires into symbols, otherwise each
// x4 device gives one symbol per codeword from two beats. A poisoned line
// discards its data and sends the fixed poison words instead.
module cmb_ecc_line_enc
  import cmb_pkg::*;
#(
    parameter bit EDGE            = 1'b0,
    // Set when the caller clears the line of a poisoned write. The poison
    // words are then ORed onto the zero codewords, which saves the mux.
    parameter bit CLEAR_ON_POISON = 1'b0
) (
    input  logic [   LineW-1:0] wr_enc_line,
    input  logic                wr_enc_poison,
    output logic [PhyDataW-1:0] enc_phy_word
);

  localparam int unsigned DqW = DramBeatW - EccSymW;
  localparam int unsigned Nibble = EccSymW / 2;

  for (genvar k = 0; k < EccCodewords; k++) begin : g_codeword
    cmb_ecc_data_t data;
    cmb_ecc_cw_t   codeword;
    cmb_ecc_cw_t   phy_codeword;

    // Data symbols from line bytes 8k to 8k+7, which go to beats 2k and 2k+1
    for (genvar i = 0; i < EccDataSyms; i++) begin : g_data
      if (EDGE) begin : g_x8
        assign data[i] = wr_enc_line[(k*EccDataSyms+i)*EccSymW+:EccSymW];
      end else begin : g_x4
        assign data[i] = {
          wr_enc_line[(2*k+1)*DqW+i*Nibble+:Nibble], wr_enc_line[2*k*DqW+i*Nibble+:Nibble]
        };
      end
    end

    cmb_ecc_enc u_enc (
        .enc_data    (data),
        .enc_codeword(codeword)
    );

    if (CLEAR_ON_POISON) begin : g_poison_or
      assign phy_codeword = codeword | (wr_enc_poison ? EccPoisonWord[k] : '0);
    end else begin : g_poison_mux
      assign phy_codeword = wr_enc_poison ? EccPoisonWord[k] : codeword;
    end

    // Symbols back onto the two beats
    if (EDGE) begin : g_x8_beats
      assign enc_phy_word[2*k*DramBeatW+:DramBeatW] = {
        phy_codeword[0], phy_codeword[5], phy_codeword[4], phy_codeword[3], phy_codeword[2]
      };
      assign enc_phy_word[(2*k+1)*DramBeatW+:DramBeatW] = {
        phy_codeword[1], phy_codeword[9], phy_codeword[8], phy_codeword[7], phy_codeword[6]
      };
    end else begin : g_x4_beats
      // Device d drives DQ[4d+3:4d] for d below 8, CB[3:0] as device 8 and CB[7:4] as device 9
      for (genvar d = 0; d < EccSyms; d++) begin : g_device
        localparam int unsigned Pos = (d < EccDataSyms) ? d + 2 : d - EccDataSyms;
        localparam int unsigned EvenLsb = 2 * k * DramBeatW + d * Nibble;
        assign enc_phy_word[EvenLsb+:Nibble] = phy_codeword[Pos][Nibble-1:0];
        assign enc_phy_word[EvenLsb+DramBeatW+:Nibble] = phy_codeword[Pos][EccSymW-1:Nibble];
      end
    end
  end

endmodule
