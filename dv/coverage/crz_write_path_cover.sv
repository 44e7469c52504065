// Write path cover points

module crz_write_path_cover (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic wr_stall,
    input logic wr_idle,
    input logic status_stall,
    input logic status_full,
    input logic status_empty,
    input logic status_drop,
    input logic writing,
    input logic encoder_abort
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Host data port
  c_wr_backpressure :
  cover property (wr_stall);
  c_wr_host_gap :
  cover property (wr_idle);

  // Status queue
  c_status_backpressure :
  cover property (status_stall);
  c_status_queue_full :
  cover property (status_full);
  c_status_queue_drained :
  cover property (!status_empty ##1 status_empty);
  c_status_dropped :
  cover property (status_drop);

  // Soft reset while writing
  c_soft_reset_mid_sector :
  cover property (chan_rst && writing);
  c_soft_reset_status_queued :
  cover property (chan_rst && !status_empty);
  c_encoder_abort :
  cover property (encoder_abort);

endmodule

bind crz_write_path crz_write_path_cover u_write_path_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .chan_rst     (chan_rst),
    .wr_stall     (wr.tvalid && !wr.tready),
    .wr_idle      (wr.tready && !wr.tvalid && in_state == IN_FILL),
    .status_stall (status.valid && !status.ready),
    .status_full  (status_count == STATUS_COUNT_W'(STATUS_DEPTH)),
    .status_empty (status_count == '0),
    .status_drop  (status_drop),
    .writing      (ser_busy),
    .encoder_abort(enc_abort)
);
