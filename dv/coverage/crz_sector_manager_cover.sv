// Sector manager cover points

module crz_sector_manager_cover (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic alloc_granted,
    input logic alloc_refused,
    input logic slots_busy,
    input logic sector_active,
    input logic job_first,
    input logic job_second,
    input logic job_write_ext,
    input logic job_stall,
    input logic deadline_stop,
    input logic replay_start,
    input logic replay_cut,
    input logic erase_start,
    input logic redecode_start,
    input logic redecode_erased,
    input logic redecode_cancel,
    input logic desc_stall
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slot requests
  c_alloc_granted :
  cover property (alloc_granted);
  c_alloc_refused :
  cover property (alloc_refused);
  c_llr_slots_all_busy :
  cover property (slots_busy);

  // Decoding jobs
  c_job_first_pass :
  cover property (job_first);
  c_job_second_global_iteration :
  cover property (job_second);
  c_job_write_ext :
  cover property (job_write_ext);
  c_deadline_stop :
  cover property (deadline_stop);

  // Assert that an offered job never waits. The manager offers a job only in the clock after it
  // saw req_ready, and the decoder lowers req_ready only when it takes a job.
  a_job_never_waits :
  assert property (!job_stall)
  else $error("decoding job waits for the decoder");

  // Replay and erasures
  c_replay :
  cover property (replay_start);
  c_replay_cut :
  cover property (replay_cut);
  c_erasure_pointers :
  cover property (erase_start);

  // Re-decode of the retained sector
  c_redecode :
  cover property (redecode_start);
  c_redecode_with_erasure :
  cover property (redecode_erased);
  c_redecode_cancel :
  cover property (redecode_cancel);

  // Descriptor queue and soft reset
  c_desc_backpressure :
  cover property (desc_stall);
  c_soft_reset_mid_sector :
  cover property (chan_rst && sector_active);

endmodule

bind crz_sector_manager crz_sector_manager_cover u_manager_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .chan_rst       (chan_rst),
    .alloc_granted  (fmt.alloc_ack && fmt.alloc_ok),
    .alloc_refused  (fmt.alloc_ack && !fmt.alloc_ok),
    .slots_busy     (&sector_table.sector_busy),
    .sector_active  (|sector_table.sector_busy),
    .job_first      (job.req_valid && job.req_ready && !job.req.second),
    .job_second     (job.req_valid && job.req_ready && job.req.second),
    .job_write_ext  (job.req_valid && job.req_ready && job.req.write_ext),
    .job_stall      (job.req_valid && !job.req_ready),
    .deadline_stop  (job.stop || (|job.stop_slots)),
    .replay_start   (sector_table.replay_start),
    .replay_cut     (replay_cut),
    .erase_start    (erase_start),
    .redecode_start (sector_table.redecode_start),
    .redecode_erased(sector_table.redecode_start && retained_range_count != '0),
    .redecode_cancel(sector_table.redecode_cancel),
    .desc_stall     (desc.valid && !desc.ready)
);
