// Write path model checks

module chan_wr_model_tb;
  import crz_tb_dpi_pkg::*;

  int seed;
  int failures;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("chan_wr_model: seed %0d", seed);

    // Check CRC, LDPC encoder, layout and precoder
    failures = crz_wr_check(seed);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", failures);
    $finish;
  end
endmodule
