// Descriptor queue checker

module crz_manager_status_checker (
    input logic               clk,
    input logic               rst_n,
    input logic               chan_rst,
    input logic               desc_valid,
    input logic               desc_ready,
    input crz_pkg::crz_desc_t desc_value,
    input logic               rec_valid,
    input logic               desc_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst); a_desc_hold :
  assert property (desc_valid && !desc_ready |=> chan_rst || (desc_valid && $stable(desc_value)))
  else $error("descriptor changed before it was taken");

  a_desc_room :
  assert property (rec_valid |-> !desc_full)
  else $error("descriptor queue overflow");

endmodule

`ifndef SYNTHESIS
bind crz_manager_status crz_manager_status_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .chan_rst  (chan_rst),
    .desc_valid(desc.valid),
    .desc_ready(desc.ready),
    .desc_value(desc.desc),
    .rec_valid (rec_valid),
    .desc_full (desc_full)
);
`endif
