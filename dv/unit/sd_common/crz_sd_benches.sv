// Soft detector benches

module crz_sd_benches #(
    parameter int unsigned LANES  = 8,
    parameter bit          LIVE   = 1,
    parameter bit          REPLAY = 0
);
  // Benches on one detector configuration, the frame bench by default
  crz_sd_tb #(
      .LANES (LANES),
      .LIVE  (LIVE),
      .REPLAY(REPLAY)
  ) u_frames ();

  crz_sd_short_tb #(
      .LANES (LANES),
      .LIVE  (LIVE),
      .REPLAY(REPLAY),
      .BENCH ("short")
  ) u_short ();

  // Reject a bench name that neither bench answers to
  initial begin
    string name;
    if ($value$plusargs("bench=%s", name) && name != "short") begin
      $display("TEST FAILED: unknown bench '%s'", name);
      $finish;
    end
  end
endmodule
