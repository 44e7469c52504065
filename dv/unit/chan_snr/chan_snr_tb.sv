// Channel SNR and AFE checks

module chan_snr_tb;
  import crz_tb_dpi_pkg::*;

  int seed;
  int failures;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("chan_snr: seed %0d", seed);

    // Check SNR scaling and PW50
    failures = crz_chan_check_snr(seed);

    // Check precompensation, shift and defects
    failures += crz_chan_check_medium(seed);

    // Check AFE sampling, code latency and gain
    failures += crz_chan_check_afe(seed);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", failures);
    $finish;
  end
endmodule
