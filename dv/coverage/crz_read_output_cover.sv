// Read output cover points

module crz_read_output_cover (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic sending,
    input logic rd_stall,
    input logic status_stall,
    input logic fifo_full,
    input logic fifo_empty,
    input logic column_queue_full,
    input logic no_data_sector
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Read-data and status ports
  c_rd_backpressure :
  cover property (rd_stall);
  c_status_backpressure :
  cover property (status_stall);

  // Word FIFO and column queue
  c_fifo_full :
  cover property (fifo_full);
  c_fifo_drained :
  cover property (!fifo_empty ##1 fifo_empty);

  // Assert that the third entry stays empty. Column reads stop while the queue and the read in
  // flight hold two columns, so the queue can never fill.
  a_column_queue_never_full :
  assert property (!column_queue_full)
  else $error("column queue full");

  // Sectors without data and soft reset
  c_status_only_sector :
  cover property (no_data_sector);
  c_soft_reset_mid_sector :
  cover property (chan_rst && sending);

endmodule

bind crz_read_output crz_read_output_cover u_read_output_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .chan_rst         (cfg.chan_rst),
    .sending          (state == ST_PRIME || state == ST_RUN || state == ST_DRAIN),
    .rd_stall         (rd.tvalid && !rd.tready),
    .status_stall     (status.valid && !status.ready),
    .fifo_full        (fifo_full),
    .fifo_empty       (fifo_empty),
    .column_queue_full(colq_count == 2'(COLQ_DEPTH)),
    .no_data_sector   (state == ST_IDLE && desc.valid && desc.ready && !desc.desc.has_data)
);
