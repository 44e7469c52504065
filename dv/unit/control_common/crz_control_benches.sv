// Control unit benches

module crz_control_benches;
  crz_control_apb_tb #(.BENCH("apb")) u_apb ();
  crz_control_regs_tb #(.BENCH("regs")) u_regs ();
  crz_control_stats_tb #(.BENCH("stats")) u_stats ();
  crz_control_zones_tb #(.BENCH("zones")) u_zones ();

  // Reject a run that selects no bench
  initial begin
    string name;
    if (!$value$plusargs("bench=%s", name) ||
        !(name inside {"apb", "regs", "stats", "zones"})) begin
      $display("TEST FAILED: unknown bench '%s'", name);
      $finish;
    end
  end
endmodule
