// Sector manager checker

module crz_sector_manager_checker (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic llr_collision,
    input logic sample_collision,
    input logic ap_collision
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst);

  // Buffer macro ports
  a_llr_ports :
  assert property (!llr_collision)
  else $error("two accesses met on one LLR buffer macro");

  a_sample_ports :
  assert property (!sample_collision)
  else $error("live write and replay read met on one sample macro");

  a_apriori_ports :
  assert property (!ap_collision)
  else $error("extrinsic write and replay read met on one a-priori macro");

endmodule

`ifndef SYNTHESIS
bind crz_sector_manager crz_sector_manager_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .chan_rst        (chan_rst),
    .llr_collision   (llr_collision),
    .sample_collision(sample_collision),
    .ap_collision    (ap_collision)
);
`endif
