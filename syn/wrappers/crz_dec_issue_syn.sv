// LDPC issue logic with one APP slice and one check-state slice for block layout

module crz_dec_issue_syn
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned APP_WIDTH   = APP_SLICE_W,
    parameter int unsigned STATE_WIDTH = STATE_SLICE_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     restart,
    input  logic                     iterating,
    input  logic                     halt,
    input  logic                     stop,
    input  logic [LAYER_COUNT_W-1:0] layer_limit,
    input  logic [LAYER_COUNT_W-1:0] wb_released,
    input  logic [   QFIFO_ADDR_W:0] qfifo_count,
    output logic                     issue_go,
    output logic [       EDGE_W-1:0] issue_edge,
    output logic [        IDX_W-1:0] issue_index,
    output logic [      LAYER_W-1:0] issue_layer,
    output logic                     issue_parity,
    output logic [   LDPC_COL_W-1:0] issue_col,
    output logic [      SHIFT_W-1:0] issue_shift,
    output logic                     issue_first,
    output logic                     issue_last,
    input  logic                     iter_buffer,
    output logic [    APP_WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [   LDPC_COL_W-1:0] wr_col,
    input  logic [   LDPC_COL_W-1:0] wr_col_next,
    input  logic [    APP_WIDTH-1:0] wr_data,
    input  logic                     load_en,
    input  logic                     load_buffer,
    input  logic [   LDPC_COL_W-1:0] load_col,
    input  logic [    APP_WIDTH-1:0] load_data,
    input  logic                     out_en,
    input  logic                     out_buffer,
    input  logic [   LDPC_COL_W-1:0] out_col,
    output logic [    APP_WIDTH-1:0] out_data,
    output logic [   LDPC_BANKS-1:0] bank_queued,
    output logic                     queues_empty,
    input  logic                     state_read_next,
    input  logic [      LAYER_W-1:0] state_read_layer_next,
    output logic [  STATE_WIDTH-1:0] state_rdata,
    input  logic                     state_write_next,
    input  logic [      LAYER_W-1:0] state_write_layer_next,
    input  logic [  STATE_WIDTH-1:0] state_wdata
);

  logic [LDPC_COL_W-1:0]                 issue_col_next;
  logic [ LDPC_COLS-1:0]                 pending;
  logic [LDPC_BANKS-1:0]                 write_due;
  logic [LDPC_BANKS-1:0][LDPC_COL_W-1:0] write_due_col;

  crz_ldpc_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (restart),
      .iterating     (iterating),
      .halt          (halt),
      .stop          (stop),
      .layer_limit   (layer_limit),
      .wb_released   (wb_released),
      .qfifo_count   (qfifo_count),
      .pending       (pending),
      .bank_queued   (bank_queued),
      .write_due     (write_due),
      .write_due_col (write_due_col),
      .issue_go      (issue_go),
      .issue_edge    (issue_edge),
      .issue_index   (issue_index),
      .issue_layer   (issue_layer),
      .issue_parity  (issue_parity),
      .issue_col     (issue_col),
      .issue_col_next(issue_col_next),
      .issue_shift   (issue_shift),
      .issue_first   (issue_first),
      .issue_last    (issue_last)
  );

  crz_ldpc_app_mem #(
      .WIDTH(APP_WIDTH)
  ) u_app (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_pending(restart),
      .iter_buffer  (iter_buffer),
      .rd_en        (issue_go),
      .rd_col       (issue_col),
      .rd_col_next  (issue_col_next),
      .rd_data      (rd_data),
      .wr_en        (wr_en),
      .wr_col       (wr_col),
      .wr_col_next  (wr_col_next),
      .wr_data      (wr_data),
      .load_en      (load_en),
      .load_buffer  (load_buffer),
      .load_col     (load_col),
      .load_data    (load_data),
      .out_en       (out_en),
      .out_buffer   (out_buffer),
      .out_col      (out_col),
      .out_data     (out_data),
      .pending      (pending),
      .bank_queued  (bank_queued),
      .write_due    (write_due),
      .write_due_col(write_due_col),
      .queues_empty (queues_empty)
  );

  crz_ldpc_state_ram #(
      .WIDTH      (STATE_WIDTH),
      .SLICE_WIDTH(STATE_SLICE_W)
  ) u_state_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_next       (state_read_next),
      .read_layer_next (state_read_layer_next),
      .rdata           (state_rdata),
      .write_next      (state_write_next),
      .write_layer_next(state_write_layer_next),
      .wdata           (state_wdata)
  );

endmodule
