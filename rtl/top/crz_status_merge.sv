// Read and write status merge

module crz_status_merge
  import crz_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          crz_status_if.dst rd_status,
          crz_status_if.dst wr_status,
          crz_status_if.src out
);

  logic out_free;
  logic pick_write;
  logic prefer_write;
  logic take_read;
  logic take_write;

  // Alternate priority so neither direction starves
  assign out_free = !out.valid || out.ready;
  assign pick_write = wr_status.valid && (prefer_write || !rd_status.valid);
  assign take_write = out_free && pick_write;
  assign take_read = out_free && rd_status.valid && !pick_write;

  assign rd_status.ready = take_read;
  assign wr_status.ready = take_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid    <= 1'b0;
      out.status   <= '0;
      prefer_write <= 1'b0;
    end else begin
      if (take_write) begin
        out.valid    <= 1'b1;
        out.status   <= wr_status.status;
        prefer_write <= 1'b0;
      end else if (take_read) begin
        out.valid    <= 1'b1;
        out.status   <= rd_status.status;
        prefer_write <= 1'b1;
      end else if (out.ready) begin
        out.valid <= 1'b0;
      end
    end
  end

endmodule
