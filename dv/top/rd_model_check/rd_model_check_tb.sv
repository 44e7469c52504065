// Read model self-check

module rd_model_check_tb;
  import "DPI-C" function int crz_model_read_selfcheck(input int seed);

  int seed;
  int failures;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;

    failures = crz_model_read_selfcheck(seed);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d model self-check failures", failures);
    $finish;
  end
endmodule
