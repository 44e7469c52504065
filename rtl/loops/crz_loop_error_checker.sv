// Loop error checker

module crz_loop_error_checker #(
    parameter int unsigned SPAN = 16
) (
    input logic clk,
    input logic flush,
    input logic valid,
    input logic start,
    input logic restart,
    input logic update
);

  localparam int unsigned COUNT_W = $clog2(SPAN + 1);

  logic [COUNT_W-1:0] since_restart;

  // Count the valid clocks of the sector back to its restart clock
  always_ff @(posedge clk) begin
    if (flush || (valid && start)) since_restart <= COUNT_W'(SPAN);
    else if (valid && restart) since_restart <= COUNT_W'(1);
    else if (valid && since_restart < COUNT_W'(SPAN)) since_restart <= since_restart + 1'b1;
  end

  // The unit reads the restart lanes with the previous clock's decisions. This holds only while
  // no update takes in the restart clock, either through its own errors or through the lane
  // count of the sparse window.
  a_restart_before_update :
  assert property (@(posedge clk) disable iff (flush)
                   update |-> !restart && since_restart >= COUNT_W'(SPAN))
  else $error("an update takes in a restart clock");

endmodule

`ifndef SYNTHESIS
bind crz_loop_error crz_loop_error_checker #(
    .SPAN(SPAN)
) u_error_checker (
    .clk    (clk),
    .flush  (flush),
    .valid  (dec.valid),
    .start  (dec.tag.start),
    .restart(dec.restart),
    .update (dec.valid && !(|dec.erase) && dec.tag.retry != crz_pkg::RETRY_FROZEN && dd_ready)
);
`endif
