// LDPC decoder cover points

module crz_ldpc_decoder_cover (
    input logic clk,
    input logic rst_n,
    input logic converged,
    input logic first_iteration,
    input logic capped,
    input logic stopped,
    input logic load_overlap,
    input logic out_overlap
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Job endings
  c_early_stop :
  cover property (converged);
  c_early_stop_first_iteration :
  cover property (converged && first_iteration);
  c_iteration_cap :
  cover property (capped);
  c_deadline_stop :
  cover property (stopped);

  // Overlapped jobs
  c_load_during_iterations :
  cover property (load_overlap);
  c_writeout_during_iterations :
  cover property (out_overlap);

endmodule

bind crz_ldpc_decoder crz_ldpc_decoder_cover u_decoder_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .converged      (engine_done && all_known && all_zero),
    .first_iteration(iterations == ITER_W'(1)),
    .capped         (engine_done && !(all_known && all_zero)),
    .stopped        (engine_stop),
    .load_overlap   (load_en && state == ENG_ITER),
    .out_overlap    (out_en && state == ENG_ITER)
);
