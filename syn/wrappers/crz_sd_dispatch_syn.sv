// Soft-detector window dispatch for block layout

module crz_sd_dispatch_syn
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter  int unsigned LANES    = 8,
    parameter  bit          SHARED   = 0,
    parameter  bit          SOURCE   = 0,
    parameter  bit          HOLD     = 0,
    localparam int unsigned ROWS     = WIN_SPAN / LANES,
    localparam int unsigned ROW_W    = $clog2(ROWS),
    localparam int unsigned SAMPLE_W = EQ_W + 1 + LLR_W
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       valid,
    input  logic                                       first,
    input  logic                                       last,
    input  logic          [   LANES-1:0][    EQ_W-1:0] y,
    input  logic          [   LANES-1:0]               erase,
    input  logic          [   LANES-1:0][   LLR_W-1:0] apriori,
    input  logic          [         1:0]               llr_slot,
    // Only the target and the detector parameters of the context are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  crz_ctx_t                                   ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       ready,
    input  crz_sd_store_e [ ENGINES-1:0][         1:0] store_state,
    output logic                                       alloc,
    output logic          [ENGINE_W-1:0]               alloc_engine,
    output logic                                       alloc_buffer,
    output crz_sd_win_t                                alloc_win,
    output logic                                       cur_en,
    output logic          [ENGINE_W-1:0]               cur_engine,
    output logic                                       cur_buffer,
    output logic          [   ROW_W-1:0]               cur_row,
    output logic                                       prev_en,
    output logic          [ENGINE_W-1:0]               prev_engine,
    output logic                                       prev_buffer,
    output logic          [   ROW_W-1:0]               prev_row,
    output logic          [   LANES-1:0][SAMPLE_W-1:0] row_data,
    output logic                                       prev_done,
    output logic                                       cur_done,
    output logic                                       cut,
    output logic                                       conflict,
    output logic                                       length_error
);

  crz_sd_dispatch #(
      .LANES (LANES),
      .SHARED(SHARED),
      .SOURCE(SOURCE),
      .HOLD  (HOLD)
  ) u_dispatch (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (valid),
      .first       (first),
      .last        (last),
      .y           (y),
      .erase       (erase),
      .apriori     (apriori),
      .llr_slot    (llr_slot),
      .ctx         (ctx),
      .ready       (ready),
      .store_state (store_state),
      .alloc       (alloc),
      .alloc_engine(alloc_engine),
      .alloc_buffer(alloc_buffer),
      .alloc_win   (alloc_win),
      .cur_en      (cur_en),
      .cur_engine  (cur_engine),
      .cur_buffer  (cur_buffer),
      .cur_row     (cur_row),
      .prev_en     (prev_en),
      .prev_engine (prev_engine),
      .prev_buffer (prev_buffer),
      .prev_row    (prev_row),
      .row_data    (row_data),
      .prev_done   (prev_done),
      .cur_done    (cur_done),
      .cut         (cut),
      .conflict    (conflict),
      .length_error(length_error)
  );

endmodule
