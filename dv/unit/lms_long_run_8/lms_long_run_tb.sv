// Long run of the closed loops and the LMS in the live model

module lms_long_run_tb;
  import crz_acc_dpi_pkg::*;

  parameter int LANES = 8;

  int seed;
  int sectors;
  int failures;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 20;
    $display("lms_long_run: %0d lanes, seed %0d, %0d sectors", LANES, seed, sectors);

    // Check the drift of the codes and the tap energy in every sector
    failures = crz_acc_long_run(seed, LANES, sectors);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d sectors drifted beyond a limit", failures);
    $finish;
  end
endmodule
