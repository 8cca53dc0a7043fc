// RS(10,8) encoder for one codeword
module cmb_ecc_enc
  import cmb_pkg::*;
(
    input  cmb_ecc_data_t enc_data,
    output cmb_ecc_cw_t   enc_codeword
);

  cmb_ecc_sym_t data_sum;
  cmb_ecc_sym_t weighted_sum;
  cmb_ecc_sym_t check1;

  // Data sum and alpha-weighted sum
  always_comb begin
    data_sum = '0;
    weighted_sum = '0;
    for (int i = 0; i < EccDataSyms; i++) begin
      data_sum ^= enc_data[i];
      weighted_sum ^= ecc_gf_mul(enc_data[i], ecc_alpha_pow(i + 2));
    end
  end

  // Check symbols zero both syndromes
  assign check1 = ecc_gf_mul(data_sum ^ weighted_sum, EccInvOnePlusAlpha);
  assign enc_codeword = {enc_data, check1, data_sum ^ check1};

endmodule
