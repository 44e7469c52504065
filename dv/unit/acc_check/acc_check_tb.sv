// Short accuracy comparison

module acc_check_tb;
  import crz_acc_dpi_pkg::*;

  int seed;
  int failures;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("acc_check: seed %0d", seed);

    // Compare the chains at one SNR near a BER of 3e-3
    failures = crz_accuracy_check(seed);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", failures);
    $finish;
  end
endmodule
