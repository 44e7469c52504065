// Short accuracy comparison

module acc_check_tb;
  import crz_acc_dpi_pkg::*;

  int seed;
  int hold_loops;
  int failures;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("hold_loops=%d", hold_loops)) hold_loops = 0;
    $display("acc_check: seed %0d, loops %s", seed, hold_loops ? "held" : "closed");

    // Compare the chains at one SNR near a BER of 3e-3
    failures = crz_accuracy_check(seed, hold_loops);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", failures);
    $finish;
  end
endmodule
