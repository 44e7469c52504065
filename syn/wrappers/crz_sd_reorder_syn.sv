// Soft-detector LLR reorder for block layout

module crz_sd_reorder_syn
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter  int unsigned LANES     = 8,
    parameter  bit          SHARED    = 0,
    parameter  bit          SOURCE    = 0,
    localparam int unsigned OUT_ROWS  = WIN_PAYLOAD / LANES,
    localparam int unsigned OUT_ROW_W = $clog2(OUT_ROWS),
    localparam int unsigned LAST_ROWS = (2 * PAIRS_LAST + LANES - 1) / LANES
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  crz_sd_half_e [ ENGINES-1:0][      1:0]                       half_state,
    input  logic         [ ENGINES-1:0][      1:0]                       half_first,
    input  logic         [ ENGINES-1:0][      1:0]                       half_last,
    input  logic         [ ENGINES-1:0][      1:0]                       half_end,
    input  logic         [ ENGINES-1:0][      1:0][      1:0]            half_slot,
    input  logic         [ ENGINES-1:0][      1:0][LANES-1:0][LLR_W-1:0] rd_llr,
    output logic         [ENGINE_W-1:0]                                  rd_engine,
    output logic                                                         rd_half,
    output logic         [ OUT_ROW_W:0]                                  rd_row,
    output logic                                                         rd_free,
    output logic                                                         out_valid,
    output logic                                                         out_first,
    output logic                                                         out_last,
    output logic         [   LANES-1:0][LLR_W-1:0]                       out_llr,
    output logic         [         1:0]                                  out_slot
);

  crz_sd_reorder #(
      .LANES (LANES),
      .SHARED(SHARED),
      .SOURCE(SOURCE)
  ) u_reorder (
      .clk       (clk),
      .rst_n     (rst_n),
      .half_state(half_state),
      .half_first(half_first),
      .half_last (half_last),
      .half_end  (half_end),
      .half_slot (half_slot),
      .rd_llr    (rd_llr),
      .rd_engine (rd_engine),
      .rd_half   (rd_half),
      .rd_row    (rd_row),
      .rd_free   (rd_free),
      .out_valid (out_valid),
      .out_first (out_first),
      .out_last  (out_last),
      .out_llr   (out_llr),
      .out_slot  (out_slot)
  );

endmodule
