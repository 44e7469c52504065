// APP memory hazard checks

module crz_ldpc_app_mem_checker
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned WIDTH  = LDPC_Z * APP_W,
    parameter int unsigned SLICES = APP_SLICES
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   iter_buffer,
    input logic                                                   rd_en,
    input logic [LDPC_COL_W-1:0]                                  rd_col,
    input logic [     WIDTH-1:0]                                  rd_data,
    input logic                                                   wr_en,
    input logic [LDPC_COL_W-1:0]                                  wr_col,
    input logic [     WIDTH-1:0]                                  wr_data,
    input logic                                                   load_en,
    input logic                                                   load_buffer,
    input logic [LDPC_COL_W-1:0]                                  load_col,
    input logic [     WIDTH-1:0]                                  load_data,
    input logic                                                   out_en,
    input logic                                                   out_buffer,
    input logic [LDPC_COL_W-1:0]                                  out_col,
    input logic [     WIDTH-1:0]                                  out_data,
    input logic [ LDPC_COLS-1:0]                                  pending,
    input logic [LDPC_BANKS-1:0]                                  bank_queued,
    input logic                                                   queues_empty,
    input logic [LDPC_BANKS-1:0]                                  queue_valid,
    input logic [LDPC_BANKS-1:0][LDPC_COL_W-1:0]                  engine_write_col,
    input logic [LDPC_BANKS-1:0][    SLICES-1:0]                  queued_copy,
    input logic [LDPC_BANKS-1:0][    SLICES-1:0][BANK_ADDR_W-1:0] read_addr_copy,
    input logic [LDPC_BANKS-1:0][    SLICES-1:0][BANK_ADDR_W-1:0] write_addr_copy
);

  // Follow the newest value of every word of both buffers
  logic [WIDTH-1:0] newest          [APP_BUFFERS][LDPC_COLS];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] out_expected;
  logic             written_now;
  logic             overflow;
  logic             sweep_on_engine;

  always_ff @(posedge clk) begin
    if (wr_en) newest[iter_buffer][wr_col] <= wr_data;
    if (load_en) newest[load_buffer][load_col] <= load_data;
  end

  assign expected = newest[iter_buffer][rd_col];
  assign out_expected = newest[out_buffer][out_col];
  assign written_now = (wr_en && wr_col == rd_col)
      || (load_en && load_buffer == iter_buffer && load_col == rd_col);
  assign overflow = wr_en && rd_en && (wr_col[BANK_W-1:0] == rd_col[BANK_W-1:0])
      && bank_queued[wr_col[BANK_W-1:0]];
  assign sweep_on_engine = (load_en && load_buffer == iter_buffer)
      || (out_en && out_buffer == iter_buffer);

  // A read returns the last value written to its word
  property read_is_current;
    @(posedge clk) disable iff (!rst_n) rd_en && !written_now |=> rd_data == $past(
        expected
    );
  endproperty

  property out_read_is_current;
    @(posedge clk) disable iff (!rst_n) out_en && !load_en |=> out_data == $past(
        out_expected
    );
  endproperty

  property read_never_meets_write;
    @(posedge clk) disable iff (!rst_n) rd_en |-> !written_now;
  endproperty

  property read_not_pending;
    @(posedge clk) disable iff (!rst_n) rd_en |-> !pending[rd_col];
  endproperty

  property buffer_never_overflows;
    @(posedge clk) disable iff (!rst_n) !overflow;
  endproperty

  // Loads and write-out reads keep off the buffer that the layer pipeline is using
  property sweep_apart_from_engine;
    @(posedge clk) disable iff (!rst_n) sweep_on_engine |-> !rd_en && !wr_en && queues_empty;
  endproperty

  property one_sweep_access;
    @(posedge clk) disable iff (!rst_n) !(load_en && out_en);
  endproperty

  assert property (read_is_current)
  else $error("crz_ldpc_app_mem: read of column %0d returned an old value", $past(rd_col));
  assert property (out_read_is_current)
  else
    $error("crz_ldpc_app_mem: write-out read of column %0d returned an old value", $past(out_col));
  assert property (read_never_meets_write)
  else $error("crz_ldpc_app_mem: read of column %0d in the clock of its write", rd_col);
  assert property (read_not_pending)
  else $error("crz_ldpc_app_mem: read of pending column %0d", rd_col);
  // Every slice copy of the bank controls must match the signal it was taken from
  for (genvar b = 0; b < LDPC_BANKS; b++) begin : g_bank_copy
    for (genvar s = 0; s < SLICES; s++) begin : g_slice_copy
      assert property (@(posedge clk) disable iff (!rst_n)
          queued_copy[b][s] == queue_valid[b]
          && read_addr_copy[b][s] == BANK_ADDR_W'(rd_col >> BANK_W)
          && write_addr_copy[b][s] == BANK_ADDR_W'(engine_write_col[b] >> BANK_W))
      else $error("crz_ldpc_app_mem: bank %0d slice %0d controls differ from their source", b, s);
    end
  end

  assert property (buffer_never_overflows)
  else $error("crz_ldpc_app_mem: write buffer overflow in bank %0d", wr_col[BANK_W-1:0]);
  assert property (sweep_apart_from_engine)
  else $error("crz_ldpc_app_mem: load or write-out on the buffer in use by the layer pipeline");
  assert property (one_sweep_access)
  else $error("crz_ldpc_app_mem: load and write-out read in the same clock");

endmodule

`ifndef SYNTHESIS
bind crz_ldpc_app_mem crz_ldpc_app_mem_checker #(
    .WIDTH (WIDTH),
    .SLICES(SLICES)
) app_mem_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .iter_buffer     (iter_buffer),
    .rd_en           (rd_en),
    .rd_col          (rd_col),
    .rd_data         (rd_data),
    .wr_en           (wr_en),
    .wr_col          (wr_col),
    .wr_data         (wr_data),
    .load_en         (load_en),
    .load_buffer     (load_buffer),
    .load_col        (load_col),
    .load_data       (load_data),
    .out_en          (out_en),
    .out_buffer      (out_buffer),
    .out_col         (out_col),
    .out_data        (out_data),
    .pending         (pending),
    .bank_queued     (bank_queued),
    .queues_empty    (queues_empty),
    .queue_valid     (queue_valid),
    .engine_write_col(engine_write_col),
    .queued_copy     (queued_copy),
    .read_addr_copy  (read_addr_copy),
    .write_addr_copy (write_addr_copy)
);
`endif
