// Invariants of the codeword decoder
module cmb_ecc_dec_chk
  import cmb_pkg::*;
(
    input cmb_ecc_data_t                 read_data,
    input cmb_ecc_data_t                 dec_data,
    input cmb_ecc_status_e               dec_status,
    input logic            [EccPosW-1:0] dec_position,
    input logic            [EccSyms-1:0] error_hit
);

  logic [EccDataSyms-1:0] changed;

  for (genvar i = 0; i < EccDataSyms; i++) begin : g_changed
    assign changed[i] = dec_data[i] != read_data[i];
  end

  // The decoder has no clock, so these are immediate assertions on settled values.
  always_comb begin
    assert ($onehot0(error_hit))
    else $error("more than one error position matches");

    if (dec_status == ECC_CORRECTED) begin
      assert (dec_position < EccPosW'(EccSyms))
      else $error("error position %0d outside the codeword", dec_position);
      assert ($onehot0(changed))
      else $error("correction changed more than one data symbol");
    end else begin
      assert (dec_position == '0)
      else $error("error position %0d without a correction", dec_position);
      assert (changed == '0)
      else $error("data changed without a correction");
    end
  end

endmodule

bind cmb_ecc_dec cmb_ecc_dec_chk u_cmb_ecc_dec_chk (
    .read_data   (dec_codeword[EccSyms-1:2]),
    .dec_data    (dec_data),
    .dec_status  (dec_status),
    .dec_position(dec_position),
    .error_hit   (error_hit)
);
