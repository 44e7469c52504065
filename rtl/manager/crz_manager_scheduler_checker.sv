// Job scheduler checker

module crz_manager_scheduler_checker #(
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              chan_rst,
    input logic                                              req_valid,
    input logic                                              req_ready,
    input crz_pkg::crz_dec_job_t                             req,
    input logic                                              done_valid,
    input logic                  [                      1:0] done_slot,
    input logic                                              done_owned,
    input logic                                              alloc_req,
    input logic                  [crz_pkg::OUTPUT_SLOTS-1:0] out_busy,
    input logic                  [                SLOTS-1:0] sector_busy,
    input logic                                              free_llr_any,
    input logic                                              redecode_start,
    input logic                                              redecode_running,
    input logic                                              redecode_push,
    input logic                                              erase_start,
    input logic                                              erase_busy,
    input logic                  [                      1:0] erase_slot
);

  logic [SLOTS-1:0] dec_held;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst);

  // Follow the jobs that the decoder holds
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      dec_held <= '0;
    end else begin
      if (done_valid) dec_held[done_slot] <= 1'b0;
      if (req_valid && req_ready) dec_held[req.llr_slot] <= 1'b1;
    end
  end

  // Job handshake
  a_job_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req))
  else $error("job request changed before it was taken");

  a_done_owned :
  assert property (done_valid |-> done_owned)
  else $error("decoder done without a job");

  a_job_has_slot :
  assert property (req_valid |-> out_busy[req.out_slot] && sector_busy[req.llr_slot])
  else $error("job without its output slot or LLR slot");

  a_job_one_per_slot :
  assert property (req_valid && req_ready |-> !dec_held[req.llr_slot])
  else $error("second job taken for an LLR slot that the decoder holds");

  for (genvar s = 0; s < int'(SLOTS); s++) begin : g_held
    a_held_slot_busy :
    assert property (dec_held[s] |-> sector_busy[s])
    else $error("decoder holds a job of LLR slot %0d, which was freed", s);
  end

  // Re-decode stays out of the way of live sectors
  a_redecode_start_idle :
  assert property (redecode_start |-> sector_busy == '0)
  else $error("re-decode started while a live sector held an LLR slot");

  a_redecode_never_blocks :
  assert property (alloc_req && redecode_running |-> free_llr_any)
  else $error("a live slot request found every LLR slot held while a re-decode ran");

  a_redecode_push_after_run :
  assert property (redecode_push |-> !redecode_running)
  else $error("re-decode result queued while its run still holds a slot");

  // Erase engine passes
  a_erase_start_idle :
  assert property (erase_start |-> !erase_busy)
  else $error("erase pass started while the engine was busy");

  a_erase_slot_owned :
  assert property (erase_busy |-> sector_busy[erase_slot])
  else $error("erase pass on an LLR slot that was freed");

endmodule

`ifndef SYNTHESIS
bind crz_manager_scheduler crz_manager_scheduler_checker #(
    .SLOTS(SLOTS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .chan_rst        (chan_rst),
    .req_valid       (job.req_valid),
    .req_ready       (job.req_ready),
    .req             (job.req),
    .done_valid      (job.done_valid),
    .done_slot       (job.done.llr_slot),
    .done_owned      (done_owned),
    .alloc_req       (alloc_req),
    .out_busy        (sector_table.out_busy),
    .sector_busy     (sector_table.sector_busy),
    .free_llr_any    (sector_table.free_llr_any),
    .redecode_start  (sector_table.redecode_start),
    .redecode_running(redecode_running),
    .redecode_push   (redecode_push),
    .erase_start     (erase_start),
    .erase_busy      (erase_busy),
    .erase_slot      (erase_slot)
);
`endif
