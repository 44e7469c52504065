// LDPC decoder protocol checks

module crz_ldpc_decoder_checker
  import crz_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned STOP_BOUND = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             req_valid,
    input logic                             req_ready,
    input crz_dec_job_t                     req,
    input logic                             stop_seen,
    input logic                             iterating,
    input logic                             writing_out,
    input logic                             done_valid,
    input logic         [       ITER_W-1:0] done_iters,
    input logic         [LAYER_COUNT_W-1:0] layer_limit,
    input logic                             hd_valid,
    input logic                             ext_valid,
    input logic         [   QFIFO_ADDR_W:0] qfifo_count
);

  logic [1:0] outstanding;

  // Count jobs taken and not yet finished
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(req_valid && req_ready) - 2'(done_valid);
    end
  end

  property no_ready_in_reset;
    @(posedge clk) !rst_n |-> !req_ready;
  endproperty

  property request_held;
    @(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
        req
    );
  endproperty

  property done_needs_job;
    @(posedge clk) disable iff (!rst_n) done_valid |-> outstanding != 2'd0;
  endproperty

  property at_most_two_jobs;
    @(posedge clk) disable iff (!rst_n) outstanding <= 2'd2;
  endproperty

  property done_is_pulse;
    @(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid;
  endproperty

  property done_within_cap;
    @(posedge clk) disable iff (!rst_n)
        done_valid |-> LAYER_COUNT_W'(done_iters) * LAYER_COUNT_W'(LDPC_ROWS) <= layer_limit;
  endproperty

  property stop_is_prompt;
    @(posedge clk) disable iff (!rst_n) $rose(
        stop_seen
    ) && iterating |-> ##[1:STOP_BOUND] hd_valid;
  endproperty

  property output_only_when_writing;
    @(posedge clk) disable iff (!rst_n) hd_valid || ext_valid |-> writing_out;
  endproperty

  property qfifo_in_range;
    @(posedge clk) disable iff (!rst_n) qfifo_count <= (QFIFO_ADDR_W + 1)'(QFIFO_WORDS);
  endproperty

  assert property (no_ready_in_reset)
  else $error("crz_ldpc_decoder: req_ready during reset");
  assert property (request_held)
  else $error("crz_ldpc_decoder: job request changed before it was taken");
  assert property (done_needs_job)
  else $error("crz_ldpc_decoder: done_valid without a job");
  assert property (at_most_two_jobs)
  else $error("crz_ldpc_decoder: more than two jobs taken");
  assert property (done_is_pulse)
  else $error("crz_ldpc_decoder: done_valid held for two clocks");
  assert property (done_within_cap)
  else $error("crz_ldpc_decoder: %0d iterations exceed the cap", done_iters);
  assert property (stop_is_prompt)
  else $error("crz_ldpc_decoder: no results within %0d clocks of stop", STOP_BOUND);
  assert property (output_only_when_writing)
  else $error("crz_ldpc_decoder: column write outside the output phase");
  assert property (qfifo_in_range)
  else $error("crz_ldpc_decoder: message buffer count %0d out of range", qfifo_count);

endmodule

`ifndef SYNTHESIS
bind crz_ldpc_decoder crz_ldpc_decoder_checker decoder_checker (
    .clk        (clk),
    .rst_n      (dp_rst_n),
    .req_valid  (job.req_valid),
    .req_ready  (job.req_ready),
    .req        (job.req),
    .stop_seen  (stop_seen),
    .iterating  (state == DEC_ITER),
    .writing_out(state == DEC_OUTPUT),
    .done_valid (job.done_valid),
    .done_iters (job.done.iters),
    .layer_limit(layer_limit),
    .hd_valid   (hd.valid),
    .ext_valid  (ext.valid),
    .qfifo_count(qfifo_count)
);
`endif
