// ECC unit testbench against the galois vectors in dv/tests/cases

module tb_ecc;
  import cmb_pkg::*;
  import cmb_ecc_tb_pkg::*;

  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  cmb_ecc_tb_if tb_if (.clk(clk));

  cmb_ecc_enc u_cw_enc (
      .enc_data    (tb_if.cw_enc_data),
      .enc_codeword(tb_if.cw_enc_codeword)
  );

  cmb_ecc_dec u_cw_dec (
      .dec_codeword(tb_if.cw_dec_codeword),
      .dec_data    (tb_if.cw_dec_data),
      .dec_status  (tb_if.cw_dec_status),
      .dec_position(tb_if.cw_dec_position)
  );

  for (genvar m = 0; m < 2; m++) begin : g_map
    cmb_ecc_line_enc #(
        .EDGE(m == 1)
    ) u_line_enc (
        .wr_enc_line  (tb_if.enc_line[m]),
        .wr_enc_poison(tb_if.enc_poison[m]),
        .enc_phy_word (tb_if.enc_word[m])
    );

    cmb_ecc_line_dec #(
        .EDGE(m == 1)
    ) u_line_dec (
        .clk          (clk),
        .rst_n        (tb_if.rst_n),
        .phy_dec_valid(tb_if.dec_in_valid[m]),
        .phy_dec_word (tb_if.dec_in_word[m]),
        .dec_valid_s1 (tb_if.dec_out_valid[m]),
        .dec_line_s1  (tb_if.dec_out_line[m]),
        .dec_status_s1(tb_if.dec_out_status[m]),
        .dec_device_s1(tb_if.dec_out_device[m])
    );
  end

  // Cycle watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "ecc: watchdog expired after %0d cycles", MaxCycles);
  end

  initial begin
    ecc_env env;
    string  case_dir;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    env = new(tb_if, case_dir);

    tb_if.rst_n = 1'b0;
    tb_if.dec_in_valid = '0;
    tb_if.enc_poison = '0;
    repeat (2) @(negedge clk);
    tb_if.rst_n = 1'b1;

    env.run_codewords();
    env.run_line_encoder();
    env.run_line_decoder();

    env.sb.report();
    if (env.sb.passed == 0) $fatal(1, "ecc: no vector was checked");
    $display("ecc: %0d passed, %0d failed", env.sb.passed, env.sb.failed);
    $finish;
  end

endmodule
