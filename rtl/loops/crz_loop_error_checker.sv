// Loop error checker

module crz_loop_error_checker
  import crz_pkg::*;
#(
    parameter int unsigned LEVEL_W = 6
) (
    input logic                      clk,
    input logic                      flush,
    input logic                      restart,
    input logic        [        1:0] x,
    input crz_target_t               target,
    input logic                      first_enters,
    input logic signed [LEVEL_W-1:0] level_before,
    input logic signed [LEVEL_W-1:0] level_first,
    input logic signed [LEVEL_W-1:0] level_second
);

  logic checking;
  int flat_level;
  int second_level;

  // Form the levels of a track that stood at x[0] before lane 0
  always_ff @(posedge clk) begin
    int level_sum;
    int level_tail;
    level_sum  = 0;
    level_tail = 0;
    for (int m = 0; m < TARGET_TAPS; m++) level_sum += int'($signed(target.g[m]));
    for (int m = 1; m < TARGET_TAPS; m++) level_tail += int'($signed(target.g[m]));
    checking <= !flush && restart;
    flat_level <= x[0] ? level_sum : -level_sum;
    second_level <= (x[1] ? int'($signed(target.g[0])) : -int'($signed(target.g[0])))
        + (x[0] ? level_tail : -level_tail);
  end

  // Check the levels that reach back across the edge of a restart clock
  a_restart_levels :
  assert property (@(posedge clk) disable iff (flush)
                   checking |-> int'(level_first) == flat_level
                   && int'(level_second) == second_level
                   && (!first_enters || int'(level_before) == flat_level))
  else $error("a restart clock reads bits before lane 0 other than x[0]");

endmodule

`ifndef SYNTHESIS
bind crz_loop_error crz_loop_error_checker #(
    .LEVEL_W(LEVEL_W)
) u_error_checker (
    .clk         (clk),
    .flush       (flush),
    .restart     (dec.valid && dec.restart),
    .x           (dec.x[1:0]),
    .target      (target),
    .first_enters(first_enters),
    .level_before(level[0]),
    .level_first (level[1]),
    .level_second(level[2])
);
`endif
