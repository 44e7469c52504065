// APP memory hazard checks

module crz_ldpc_app_mem_checker
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             rd_en,
    input logic                             rd_mark,
    input logic [LDPC_COL_W-1:0]            rd_col,
    input logic [    LDPC_Z-1:0][APP_W-1:0] rd_data,
    input logic                             wr_en,
    input logic [LDPC_COL_W-1:0]            wr_col,
    input logic [    LDPC_Z-1:0][APP_W-1:0] wr_data,
    input logic                             load_en,
    input logic [LDPC_COL_W-1:0]            load_col,
    input logic [    LDPC_Z-1:0][APP_W-1:0] load_data,
    input logic [ LDPC_COLS-1:0]            pending,
    input logic [LDPC_BANKS-1:0]            bank_queued
);

  // Follow the newest value of every word
  logic [LDPC_Z-1:0][APP_W-1:0] newest      [LDPC_COLS];
  logic [LDPC_Z-1:0][APP_W-1:0] expected;
  logic                         written_now;
  logic                         overflow;

  always_ff @(posedge clk) begin
    if (wr_en) newest[wr_col] <= wr_data;
    if (load_en) newest[load_col] <= load_data;
  end

  assign expected = newest[rd_col];
  assign written_now = (wr_en && wr_col == rd_col) || (load_en && load_col == rd_col);
  assign overflow = wr_en && rd_en && (wr_col[BANK_W-1:0] == rd_col[BANK_W-1:0])
      && bank_queued[wr_col[BANK_W-1:0]];

  // A read returns the last value written to its word
  property read_is_current;
    @(posedge clk) disable iff (!rst_n) rd_en && !written_now |=> rd_data == $past(
        expected
    );
  endproperty

  property read_never_meets_write;
    @(posedge clk) disable iff (!rst_n) rd_en |-> !written_now;
  endproperty

  property marked_read_not_pending;
    @(posedge clk) disable iff (!rst_n) rd_en && rd_mark |-> !pending[rd_col];
  endproperty

  property buffer_never_overflows;
    @(posedge clk) disable iff (!rst_n) !overflow;
  endproperty

  assert property (read_is_current)
  else $error("crz_ldpc_app_mem: read of column %0d returned an old value", $past(rd_col));
  assert property (read_never_meets_write)
  else $error("crz_ldpc_app_mem: read of column %0d in the clock of its write", rd_col);
  assert property (marked_read_not_pending)
  else $error("crz_ldpc_app_mem: read of pending column %0d", rd_col);
  assert property (buffer_never_overflows)
  else $error("crz_ldpc_app_mem: write buffer overflow in bank %0d", wr_col[BANK_W-1:0]);

endmodule

`ifndef SYNTHESIS
bind crz_ldpc_app_mem crz_ldpc_app_mem_checker app_mem_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_en      (rd_en),
    .rd_mark    (rd_mark),
    .rd_col     (rd_col),
    .rd_data    (rd_data),
    .wr_en      (wr_en),
    .wr_col     (wr_col),
    .wr_data    (wr_data),
    .load_en    (load_en),
    .load_col   (load_col),
    .load_data  (load_data),
    .pending    (pending),
    .bank_queued(bank_queued)
);
`endif
