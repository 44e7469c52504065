// Floating-point channel model checks

module chan_float_tb;
  import crz_tb_dpi_pkg::*;

  int seed;
  int failures;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("chan_float: seed %0d", seed);

    // Check error rates against noise and detector choice
    failures = crz_float_check(seed);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", failures);
    $finish;
  end
endmodule
