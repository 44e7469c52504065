// Timing loop cover points

module crz_timing_loop_cover (
    input logic clk,
    input logic rst_n,
    input logic apply,
    input logic register_frozen,
    input logic sector_frozen,
    input logic hold
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Track, freeze and hold
  c_timing_update :
  cover property (apply);
  c_timing_frozen :
  cover property (register_frozen);
  c_timing_retry_frozen :
  cover property (sector_frozen);
  c_timing_hold_on_defect :
  cover property (hold);

endmodule

bind crz_timing_loop crz_timing_loop_cover u_timing_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .apply          (apply),
    .register_frozen(term_valid && cfg.glb.timing_freeze),
    .sector_frozen  (term_valid && !cfg.glb.timing_freeze && frozen),
    .hold           (hold)
);
