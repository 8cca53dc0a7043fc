// RS(10,8) decoder for one codeword. The two syndromes are compared against
// the poison syndrome, zero, and the ten single-error patterns S1 = alpha^j * S0.
// A single error at position j is corrected by adding S0 to that symbol. Every
// other syndrome is uncorrectable and the data symbols pass through as read.
module cmb_ecc_dec
  import cmb_pkg::*;
(
    input  cmb_ecc_cw_t                   dec_codeword,
    output cmb_ecc_data_t                 dec_data,
    output cmb_ecc_status_e               dec_status,
    output logic            [EccPosW-1:0] dec_position
);

  cmb_ecc_sym_t syndrome0;
  cmb_ecc_sym_t syndrome1;
  logic [EccSyms-1:0] error_hit;
  logic syndrome_zero;
  logic syndrome_poison;

  // Syndromes
  always_comb begin
    syndrome0 = '0;
    syndrome1 = '0;
    for (int j = 0; j < EccSyms; j++) begin
      syndrome0 ^= dec_codeword[j];
      syndrome1 ^= ecc_gf_mul(dec_codeword[j], ecc_alpha_pow(j));
    end
  end

  assign syndrome_zero   = (syndrome0 == '0) && (syndrome1 == '0);
  assign syndrome_poison = (syndrome0 == EccPoisonS0) && (syndrome1 == EccPoisonS1);

  // Single error locator
  // At most one bit is set, because the powers alpha^0 to alpha^9 differ.
  always_comb begin
    for (int j = 0; j < EccSyms; j++) begin
      error_hit[j] = (syndrome0 != '0) && (syndrome1 == ecc_gf_mul(syndrome0, ecc_alpha_pow(j)));
    end
  end

  always_comb begin
    dec_position = '0;
    for (int j = 0; j < EccSyms; j++) begin
      if (error_hit[j]) dec_position |= EccPosW'(j);
    end
  end

  // Status
  always_comb begin
    if (syndrome_poison) dec_status = ECC_POISONED;
    else if (syndrome_zero) dec_status = ECC_CLEAN;
    else if (|error_hit) dec_status = ECC_CORRECTED;
    else dec_status = ECC_UNCORRECTABLE;
  end

  // Correction
  // The poison syndrome is not a single-error pattern, so error_hit needs no poison mask.
  always_comb begin
    for (int i = 0; i < EccDataSyms; i++) begin
      dec_data[i] = dec_codeword[i+2] ^ (error_hit[i+2] ? syndrome0 : '0);
    end
  end

endmodule
