// FIFO invariants

module crz_fifo_checker #(
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  property no_overflow;
    @(posedge clk) disable iff (!rst_n) !(push && full && !pop);
  endproperty

  property no_underflow;
    @(posedge clk) disable iff (!rst_n) !(pop && empty);
  endproperty

  property count_in_range;
    @(posedge clk) disable iff (!rst_n) count <= ($clog2(
        DEPTH + 1
    ))'(DEPTH);
  endproperty

  assert property (count_in_range)
  else $error("crz_fifo: count beyond depth");
  assert property (no_overflow)
  else $error("crz_fifo: push while full");
  assert property (no_underflow)
  else $error("crz_fifo: pop while empty");

endmodule

`ifndef SYNTHESIS
bind crz_fifo crz_fifo_checker #(
    .DEPTH(DEPTH)
) fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
`endif
