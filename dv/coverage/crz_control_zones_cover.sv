// Zone bank cover points

module crz_control_zones_cover (
    input logic clk,
    input logic rst_n,
    input logic bank_switch,
    input logic old_bank_busy,
    input logic next_zone_write,
    input logic loading,
    input logic load_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Bank hand-over
  c_bank_switch :
  cover property (bank_switch);
  c_bank_switch_mid_traffic :
  cover property (bank_switch && old_bank_busy);

  // Bank loading
  c_zone_loaded :
  cover property (load_done);
  c_next_zone_while_loading :
  cover property (next_zone_write && loading);

endmodule

bind crz_control_zones crz_control_zones_cover u_zones_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .bank_switch    (take && pending_valid),
    .old_bank_busy  (bank_users[active_bank] != '0),
    .next_zone_write(next_zone_write),
    .loading        (pending_loading),
    .load_done      (load_done)
);
