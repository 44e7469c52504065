// Gain loop cover points

module crz_gain_loop_cover (
    input logic clk,
    input logic rst_n,
    input logic apply,
    input logic frozen,
    input logic hold
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Track, freeze and hold
  c_gain_update :
  cover property (apply);
  c_gain_frozen :
  cover property (frozen);
  c_gain_hold_on_defect :
  cover property (hold);

endmodule

bind crz_gain_loop crz_gain_loop_cover u_gain_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .apply (apply),
    .frozen(term_valid && cfg.glb.gain_freeze),
    .hold  (hold)
);
