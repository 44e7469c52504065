// Register block cover points

module crz_control_cover (
    input logic clk,
    input logic rst_n,
    input logic apb_access,
    input logic apb_write,
    input logic apb_ready,
    input logic apb_error,
    input logic chan_rst,
    input logic irq,
    input logic wr_status_lost,
    input logic redecode_cmd,
    input logic redecode_refused,
    input logic snapshot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // APB responses
  c_apb_write_error :
  cover property (apb_access && apb_write && apb_error);
  c_apb_read_error :
  cover property (apb_access && !apb_write && apb_error);
  c_apb_wait_state :
  cover property (apb_access && !apb_ready);

  // Soft reset and interrupts
  c_soft_reset :
  cover property (!chan_rst ##1 chan_rst);
  c_irq :
  cover property (!irq ##1 irq);
  c_wr_status_lost :
  cover property (wr_status_lost);

  // Retained sector commands
  c_redecode_command :
  cover property (redecode_cmd);
  c_redecode_refused :
  cover property (redecode_refused);
  c_stats_snapshot :
  cover property (snapshot);

endmodule

bind crz_control crz_control_cover u_control_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_access      (apb.psel && apb.penable),
    .apb_write       (apb.pwrite),
    .apb_ready       (apb.pready),
    .apb_error       (apb.pready && apb.pslverr),
    .chan_rst        (cfg.chan_rst),
    .irq             (irq),
    .wr_status_lost  (wr_status_lost),
    .redecode_cmd    (redecode_cmd),
    .redecode_refused(events.redecode_refused),
    .snapshot        (snapshot)
);
