// Slot table checker

module crz_manager_slots_checker (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic alloc_req,
    input logic alloc_ack
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst); a_alloc_ack :
  assert property (alloc_req |=> alloc_ack)
  else $error("slot request without acknowledge");

endmodule

`ifndef SYNTHESIS
bind crz_manager_slots crz_manager_slots_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .chan_rst (chan_rst),
    .alloc_req(fmt.alloc_req),
    .alloc_ack(fmt.alloc_ack)
);
`endif
