// Equalizer adaptation cover points

module crz_eq_lms_cover (
    input logic clk,
    input logic flush,
    input logic adapt,
    input logic frozen,
    input logic load,
    input logic start
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (flush);

  // Adapt, freeze and reload
  c_lms_adapt :
  cover property (adapt);
  c_lms_frozen :
  cover property (frozen);
  c_lms_factory_load :
  cover property (load);
  c_lms_sector_start :
  cover property (start);

endmodule

bind crz_eq_lms crz_eq_lms_cover u_lms_cover (
    .clk   (clk),
    .flush (flush),
    .adapt (apply),
    .frozen(live[STAGES] && !cfg.glb.eq_adapt),
    .load  (load),
    .start (start)
);
