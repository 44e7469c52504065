// Loop benches

module crz_loop_benches #(
    parameter int unsigned LANES = 8
);
  // Benches on one set of loops, the random bench by default
  tb_loops #(.LANES(LANES)) u_random ();

  tb_loops_acquire #(
      .LANES(LANES),
      .BENCH("acquire")
  ) u_acquire ();

  // Reject a bench name that neither bench answers to
  initial begin
    string name;
    if ($value$plusargs("bench=%s", name) && name != "acquire") begin
      $display("TEST FAILED: unknown bench '%s'", name);
      $finish;
    end
  end
endmodule
