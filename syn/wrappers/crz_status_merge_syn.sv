// Status merge with flat ports for block layout

module crz_status_merge_syn
  import crz_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        rd_status_valid,
    output logic        rd_status_ready,
    input  crz_status_t rd_status_status,
    input  logic        wr_status_valid,
    output logic        wr_status_ready,
    input  crz_status_t wr_status_status,
    output logic        out_valid,
    input  logic        out_ready,
    output crz_status_t out_status
);

  crz_status_if rd_status (.clk(clk));
  crz_status_if wr_status (.clk(clk));
  crz_status_if out (.clk(clk));

  assign rd_status.valid  = rd_status_valid;
  assign rd_status.status = rd_status_status;
  assign wr_status.valid  = wr_status_valid;
  assign wr_status.status = wr_status_status;
  assign out.ready        = out_ready;

  crz_status_merge u_status_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_status(rd_status),
      .wr_status(wr_status),
      .out      (out)
  );

  assign rd_status_ready = rd_status.ready;
  assign wr_status_ready = wr_status.ready;
  assign out_valid       = out.valid;
  assign out_status      = out.status;

endmodule
