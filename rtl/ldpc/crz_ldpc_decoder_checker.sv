// LDPC decoder protocol checks

module crz_ldpc_decoder_checker
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z,
    parameter int unsigned STOP_BOUND = 64,
    parameter int unsigned STOP_DONE_BOUND = 224,
    localparam int unsigned ROTATION_W = $clog2(Z),
    localparam int unsigned STATE_COPIES = slice_count(Z * CHK_STATE_W, STATE_SLICE_W)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         req_valid,
    input logic                                         req_ready,
    input crz_dec_job_t                                 req,
    input logic                                         engine_stop,
    input logic                                         iterating,
    input logic                                         writing_out,
    input logic                                         done_valid,
    input logic         [             1:0]              done_slot,
    input logic         [      ITER_W-1:0]              done_iters,
    input logic                                         hd_valid,
    input logic         [  QFIFO_ADDR_W:0]              qfifo_count,
    input logic         [      EDGE_W-1:0]              issue_edge,
    input logic         [  LDPC_COL_W-1:0]              issue_col,
    input logic         [  ROTATION_W-1:0]              issue_shift,
    input logic                                         issue_waits,
    input logic         [   LDPC_COLS-1:0]              pending,
    input logic                                         state_fetch,
    input logic         [     LAYER_W-1:0]              fetch_from_layer,
    input logic                                         state_write,
    input logic         [     LAYER_W-1:0]              state_write_layer,
    input logic         [STATE_COPIES-1:0]              state_read_copy,
    input logic         [STATE_COPIES-1:0][LAYER_W-1:0] state_read_layer_copy,
    input logic         [STATE_COPIES-1:0]              state_write_copy,
    input logic         [STATE_COPIES-1:0][LAYER_W-1:0] state_write_layer_copy
);

  logic [1:0] outstanding;
  logic [LLR_SLOTS-1:0] held_slots;
  logic [ITER_W-1:0] slot_cap[LLR_SLOTS];

  // Count jobs taken and not yet finished, and note their LLR slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(req_valid && req_ready) - 2'(done_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_slots <= '0;
    end else begin
      if (done_valid) held_slots[done_slot] <= 1'b0;
      if (req_valid && req_ready) held_slots[req.llr_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) slot_cap[req.llr_slot] <= (req.cap == '0) ? ITER_W'(1) : req.cap;
  end

  property no_ready_in_reset;
    @(posedge clk) !rst_n |-> !req_ready;
  endproperty

  property request_held;
    @(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
        req
    );
  endproperty

  property ready_while_room;
    @(posedge clk) disable iff (!rst_n) req_ready == (outstanding < 2'd2);
  endproperty

  property done_needs_job;
    @(posedge clk) disable iff (!rst_n) done_valid |-> outstanding != 2'd0;
  endproperty

  property at_most_two_jobs;
    @(posedge clk) disable iff (!rst_n) outstanding <= 2'd2;
  endproperty

  property done_for_held_job;
    @(posedge clk) disable iff (!rst_n) done_valid |-> held_slots[done_slot];
  endproperty

  property done_is_pulse;
    @(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid;
  endproperty

  property done_within_cap;
    @(posedge clk) disable iff (!rst_n) done_valid |-> done_iters <= slot_cap[done_slot];
  endproperty

  property stop_is_prompt;
    @(posedge clk) disable iff (!rst_n) $rose(
        engine_stop
    ) && iterating && !writing_out |-> ##[1:STOP_BOUND] hd_valid;
  endproperty

  property stop_done_prompt;
    @(posedge clk) disable iff (!rst_n) $rose(
        engine_stop
    ) && iterating && !writing_out |-> ##[1:STOP_DONE_BOUND] done_valid;
  endproperty

  property qfifo_in_range;
    @(posedge clk) disable iff (!rst_n) qfifo_count <= (QFIFO_ADDR_W + 1)'(QFIFO_WORDS);
  endproperty

  property issue_lookup_matches;
    @(posedge clk) disable iff (!rst_n) issue_col == LDPC_COL_W'(LDPC_EDGE_COL[issue_edge])
        && issue_shift == ROTATION_W'(LDPC_EDGE_SHIFT[issue_edge]);
  endproperty

  property issue_waits_matches;
    @(posedge clk) disable iff (!rst_n) issue_waits == pending[issue_col];
  endproperty

  // Every slice copy of the state RAM controls must match the signal it was taken from
  logic [LAYER_W-1:0] fetch_layer;
  assign fetch_layer = (fetch_from_layer == LAYER_W'(LDPC_LAYERS - 1)) ? '0 : fetch_from_layer + 1'b1;

  for (genvar s = 0; s < STATE_COPIES; s++) begin : g_state_copy
    assert property (@(posedge clk) disable iff (!rst_n)
        state_read_copy[s] == state_fetch && state_read_layer_copy[s] == fetch_layer
        && state_write_copy[s] == state_write && state_write_layer_copy[s] == state_write_layer)
    else $error("crz_ldpc_decoder: state RAM slice %0d controls differ from their source", s);
  end

  assert property (no_ready_in_reset)
  else $error("crz_ldpc_decoder: req_ready during reset");
  assert property (request_held)
  else $error("crz_ldpc_decoder: job request changed before it was taken");
  assert property (ready_while_room)
  else $error("crz_ldpc_decoder: req_ready %0d with %0d jobs held", req_ready, outstanding);
  assert property (done_needs_job)
  else $error("crz_ldpc_decoder: done_valid without a job");
  assert property (at_most_two_jobs)
  else $error("crz_ldpc_decoder: more than two jobs taken");
  assert property (done_for_held_job)
  else $error("crz_ldpc_decoder: done for LLR slot %0d, which holds no job", done_slot);
  assert property (done_is_pulse)
  else $error("crz_ldpc_decoder: done_valid held for two clocks");
  assert property (done_within_cap)
  else $error("crz_ldpc_decoder: %0d iterations exceed the cap", done_iters);
  assert property (stop_is_prompt)
  else $error("crz_ldpc_decoder: no results within %0d clocks of stop", STOP_BOUND);
  assert property (stop_done_prompt)
  else $error("crz_ldpc_decoder: no done_valid within %0d clocks of stop", STOP_DONE_BOUND);
  assert property (issue_lookup_matches)
  else $error("crz_ldpc_decoder: issue column or shift does not match edge %0d", issue_edge);
  assert property (issue_waits_matches)
  else $error("crz_ldpc_decoder: predicted pending bit of column %0d is wrong", issue_col);
  assert property (qfifo_in_range)
  else $error("crz_ldpc_decoder: message buffer count %0d out of range", qfifo_count);

endmodule

`ifndef SYNTHESIS
bind crz_ldpc_decoder crz_ldpc_decoder_checker #(
    .Z(Z)
) decoder_checker (
    .clk                   (clk),
    .rst_n                 (dp_rst_n),
    .req_valid             (job.req_valid),
    .req_ready             (job.req_ready),
    .req                   (job.req),
    .engine_stop           (engine_stop),
    .iterating             (state == ENG_ITER),
    .writing_out           (writing_out),
    .done_valid            (job.done_valid),
    .done_slot             (job.done.llr_slot),
    .done_iters            (job.done.iters),
    .hd_valid              (hd.valid),
    .qfifo_count           (qfifo_count),
    .issue_edge            (issue_edge),
    .issue_col             (issue_col),
    .issue_shift           (issue_shift),
    .issue_waits           (u_issue.issue_waits),
    .pending               (pending),
    .state_fetch           (state_fetch),
    .fetch_from_layer      (r_layer[2]),
    .state_write           (final_valid),
    .state_write_layer     (r_layer[4]),
    .state_read_copy       (u_state_ram.read_copy),
    .state_read_layer_copy (u_state_ram.read_layer_copy),
    .state_write_copy      (u_state_ram.write_copy),
    .state_write_layer_copy(u_state_ram.write_layer_copy)
);
`endif
