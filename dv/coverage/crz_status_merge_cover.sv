// Status merge cover points

module crz_status_merge_cover (
    input logic clk,
    input logic rst_n,
    input logic both_waiting,
    input logic out_stall
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Read and write statuses at once
  c_both_directions :
  cover property (both_waiting);
  c_status_backpressure :
  cover property (out_stall);

endmodule

bind crz_status_merge crz_status_merge_cover u_merge_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .both_waiting(rd_status.valid && wr_status.valid),
    .out_stall   (out.valid && !out.ready)
);
