// Layer pipeline issue logic

module crz_ldpc_issue
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter  int unsigned Z          = LDPC_Z,
    localparam int unsigned ROTATION_W = $clog2(Z)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     restart,
    input  logic                                     iterating,
    input  logic                                     halt,
    input  logic                                     stop,
    input  logic [LAYER_COUNT_W-1:0]                 layer_limit,
    input  logic [LAYER_COUNT_W-1:0]                 wb_released,
    input  logic [   QFIFO_ADDR_W:0]                 qfifo_count,
    input  logic [    LDPC_COLS-1:0]                 pending,
    input  logic [   LDPC_BANKS-1:0]                 bank_queued,
    input  logic [   LDPC_BANKS-1:0]                 write_due,
    input  logic [   LDPC_BANKS-1:0][LDPC_COL_W-1:0] write_due_col,
    output logic                                     issue_go,
    output logic [       EDGE_W-1:0]                 issue_edge,
    output logic [        IDX_W-1:0]                 issue_index,
    output logic [      LAYER_W-1:0]                 issue_layer,
    output logic                                     issue_parity,
    output logic [   LDPC_COL_W-1:0]                 issue_col,
    output logic [   LDPC_COL_W-1:0]                 issue_col_next,
    output logic [   ROTATION_W-1:0]                 issue_shift,
    output logic                                     issue_first,
    output logic                                     issue_last
);

  logic [LAYER_COUNT_W-1:0] issue_count;
  logic [       EDGE_W-1:0] ahead_edge;
  logic [   LDPC_COL_W-1:0] next_col;
  logic [   ROTATION_W-1:0] next_shift;
  logic                     issue_waits;
  logic                     stay_waits;
  logic                     next_waits;

  // Issue one circulant per clock
  assign issue_first = (issue_index == '0);
  assign issue_last = (issue_index == IDX_W'(LDPC_LAYER_DEGREE[issue_layer] - 1));

  assign issue_go = iterating && !halt && !stop && (issue_count < layer_limit)
      && !issue_waits && !bank_queued[issue_col[BANK_W-1:0]]
      && (qfifo_count < (QFIFO_ADDR_W + 1)'(QFIFO_WORDS))
      && !(issue_first && (issue_count - wb_released) > LAYER_COUNT_W'(2));

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      issue_edge   <= '0;
      issue_index  <= '0;
      issue_layer  <= '0;
      issue_count  <= '0;
      issue_parity <= 1'b0;
    end else if (issue_go) begin
      if (issue_last) begin
        issue_index  <= '0;
        issue_count  <= issue_count + 1'b1;
        issue_parity <= !issue_parity;
        if (issue_layer == LAYER_W'(LDPC_LAYERS - 1)) begin
          issue_layer <= '0;
          issue_edge  <= '0;
        end else begin
          issue_layer <= issue_layer + 1'b1;
          issue_edge  <= issue_edge + 1'b1;
        end
      end else begin
        issue_index <= issue_index + 1'b1;
        issue_edge  <= issue_edge + 1'b1;
      end
    end
  end

  // Look up the next two edges ahead of the issue
  // The column and shift come from registers, so the edge table and the 152-way pending select
  // stay off the path from issue_go to the APP macro address.
  always_comb begin
    if (!rst_n || restart) issue_col_next = LDPC_COL_W'(LDPC_EDGE_COL[0]);
    else if (issue_go) issue_col_next = next_col;
    else issue_col_next = issue_col;
  end

  always_ff @(posedge clk) begin
    issue_col <= issue_col_next;
    if (!rst_n || restart) begin
      ahead_edge  <= EDGE_W'(2);
      next_col    <= LDPC_COL_W'(LDPC_EDGE_COL[1]);
      next_shift  <= ROTATION_W'(LDPC_EDGE_SHIFT[1]);
      issue_shift <= ROTATION_W'(LDPC_EDGE_SHIFT[0]);
    end else if (issue_go) begin
      ahead_edge  <= (ahead_edge == EDGE_W'(LDPC_EDGES - 1)) ? '0 : ahead_edge + 1'b1;
      next_col    <= LDPC_COL_W'(LDPC_EDGE_COL[ahead_edge]);
      next_shift  <= ROTATION_W'(LDPC_EDGE_SHIFT[ahead_edge]);
      issue_shift <= next_shift;
    end
  end

  // Predict the pending bit of the column issued next clock
  // A write clears its column only when the read leaves its bank free, and a read sets its own
  // column after the clears, as in the APP memory.
  assign stay_waits = pending[issue_col]
      && !(write_due[issue_col[BANK_W-1:0]] && write_due_col[issue_col[BANK_W-1:0]] == issue_col);

  assign next_waits = (next_col == issue_col)
      || (pending[next_col]
      && !(write_due[next_col[BANK_W-1:0]] && write_due_col[next_col[BANK_W-1:0]] == next_col
      && next_col[BANK_W-1:0] != issue_col[BANK_W-1:0]));

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      issue_waits <= 1'b0;
    end else begin
      issue_waits <= issue_go ? next_waits : stay_waits;
    end
  end

endmodule
