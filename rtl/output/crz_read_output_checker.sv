// Read output checks

module crz_read_output_checker
  import crz_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tvalid,
    input logic                    tready,
    input logic        [AXI_W-1:0] tdata,
    input logic                    tlast,
    input logic                    status_valid,
    input logic                    status_ready,
    input crz_status_t             status_word,
    input logic                    has_data,
    input logic                    syndrome_ok,
    input logic                    crc_ok,
    input logic                    aborted
);

  // Hold read data until it is taken
  property data_held;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tlast
    );
  endproperty

  property status_held;
    @(posedge clk) disable iff (!rst_n) status_valid && !status_ready |=> status_valid && $stable(
        status_word
    );
  endproperty

  // Never report a sector good without a zero syndrome and a matching CRC
  property good_needs_checks;
    @(posedge clk) disable iff (!rst_n)
      status_valid && status_word.result == RESULT_GOOD |->
        has_data && syndrome_ok && crc_ok && !aborted;
  endproperty

  assert property (data_held)
  else $error("crz_read_output: read data changed while waiting");
  assert property (status_held)
  else $error("crz_read_output: status changed while waiting");
  assert property (good_needs_checks)
  else $error("crz_read_output: good status without zero syndrome and CRC match");

endmodule

`ifndef SYNTHESIS
bind crz_read_output crz_read_output_checker read_output_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .tvalid      (rd.tvalid),
    .tready      (rd.tready),
    .tdata       (rd.tdata),
    .tlast       (rd.tlast),
    .status_valid(status.valid),
    .status_ready(status.ready),
    .status_word (status.status),
    .has_data    (sector.has_data),
    .syndrome_ok (sector.syndrome_ok),
    .crc_ok      (crc_ok),
    .aborted     (aborted)
);
`endif
