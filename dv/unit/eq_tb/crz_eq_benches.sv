// Equalizer benches

module crz_eq_benches #(
    parameter int unsigned LANES = 8
);
  // Benches on one equalizer, the filter bench by default
  tb_equalizer #(.LANES(LANES)) u_filter ();

  tb_eq_lms #(
      .LANES(LANES),
      .BENCH("lms")
  ) u_lms ();

  // Reject a bench name that neither bench answers to
  initial begin
    string name;
    if ($value$plusargs("bench=%s", name) && name != "lms") begin
      $display("TEST FAILED: unknown bench '%s'", name);
      $finish;
    end
  end
endmodule
