// Status merge netlist behind the unit's own ports

module crz_status_merge
  import crz_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          crz_status_if.dst rd_status,
          crz_status_if.dst wr_status,
          crz_status_if.src out
);

  crz_status_merge_syn u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_status_valid (rd_status.valid),
      .rd_status_ready (rd_status.ready),
      .rd_status_status(rd_status.status),
      .wr_status_valid (wr_status.valid),
      .wr_status_ready (wr_status.ready),
      .wr_status_status(wr_status.status),
      .out_valid       (out.valid),
      .out_ready       (out.ready),
      .out_status      (out.status)
  );

endmodule
