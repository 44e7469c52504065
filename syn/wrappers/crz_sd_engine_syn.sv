// Soft-detector engine for unit synthesis

module crz_sd_engine_syn
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter  int unsigned LANES     = 8,
    parameter  bit          SHARED    = 0,
    localparam int unsigned ROWS      = WIN_SPAN / LANES,
    localparam int unsigned ROW_W     = $clog2(ROWS),
    localparam int unsigned OUT_ROWS  = WIN_PAYLOAD / LANES,
    localparam int unsigned OUT_ROW_W = $clog2(OUT_ROWS),
    localparam int unsigned SAMPLE_W  = EQ_W + 1 + LLR_W
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic          [1:0]                            alloc,
    input  crz_sd_win_t   [1:0]                            alloc_win,
    input  logic          [1:0]                            complete,
    input  logic          [1:0]                            complete_cut,
    input  logic          [1:0]                            complete_end,
    input  logic          [1:0][  ROW_W-1:0]               complete_row,
    input  logic          [1:0]                            wr_en,
    input  logic          [1:0][  ROW_W-1:0]               wr_row,
    input  logic          [1:0][  LANES-1:0][SAMPLE_W-1:0] wr_data,
    output crz_sd_store_e [1:0]                            store_state,
    output crz_sd_half_e  [1:0]                            half_state,
    output logic          [1:0]                            half_first,
    output logic          [1:0]                            half_last,
    output logic          [1:0]                            half_end,
    output logic          [1:0][        1:0]               half_slot,
    input  logic          [1:0]                            rd_free,
    input  logic          [1:0][OUT_ROW_W:0]               rd_row,
    output logic          [1:0][  LANES-1:0][   LLR_W-1:0] rd_llr
);

  // Register the inputs
  // Every port is registered here, as the stubs of the detector runs register theirs, so each
  // path of the engine is timed from a flop to a flop and the port budgets do not enter.
  logic        [1:0]                            alloc_q;
  crz_sd_win_t [1:0]                            alloc_win_q;
  logic        [1:0]                            complete_q;
  logic        [1:0]                            complete_cut_q;
  logic        [1:0]                            complete_end_q;
  logic        [1:0][  ROW_W-1:0]               complete_row_q;
  logic        [1:0]                            wr_en_q;
  logic        [1:0][  ROW_W-1:0]               wr_row_q;
  logic        [1:0][  LANES-1:0][SAMPLE_W-1:0] wr_data_q;
  logic        [1:0]                            rd_free_q;
  logic        [1:0][OUT_ROW_W:0]               rd_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_q    <= '0;
      complete_q <= '0;
      wr_en_q    <= '0;
      rd_free_q  <= '0;
    end else begin
      alloc_q    <= alloc;
      complete_q <= complete;
      wr_en_q    <= wr_en;
      rd_free_q  <= rd_free;
    end
    alloc_win_q    <= alloc_win;
    complete_cut_q <= complete_cut;
    complete_end_q <= complete_end;
    complete_row_q <= complete_row;
    wr_row_q       <= wr_row;
    wr_data_q      <= wr_data;
    rd_row_q       <= rd_row;
  end

  // Engine
  crz_sd_store_e [1:0]                       engine_store_state;
  crz_sd_half_e  [1:0]                       engine_half_state;
  logic          [1:0]                       engine_half_first;
  logic          [1:0]                       engine_half_last;
  logic          [1:0]                       engine_half_end;
  logic          [1:0][      1:0]            engine_half_slot;
  logic          [1:0][LANES-1:0][LLR_W-1:0] engine_rd_llr;

  // The instance is not named u_ so that the report splits the engine into its own units
  crz_sd_engine #(
      .LANES (LANES),
      .SHARED(SHARED)
  ) engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc_q),
      .alloc_win   (alloc_win_q),
      .complete    (complete_q),
      .complete_cut(complete_cut_q),
      .complete_end(complete_end_q),
      .complete_row(complete_row_q),
      .wr_en       (wr_en_q),
      .wr_row      (wr_row_q),
      .wr_data     (wr_data_q),
      .store_state (engine_store_state),
      .half_state  (engine_half_state),
      .half_first  (engine_half_first),
      .half_last   (engine_half_last),
      .half_end    (engine_half_end),
      .half_slot   (engine_half_slot),
      .rd_free     (rd_free_q),
      .rd_row      (rd_row_q),
      .rd_llr      (engine_rd_llr)
  );

  // Register the outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_state <= {2{STORE_EMPTY}};
      half_state  <= {2{HALF_FREE}};
    end else begin
      store_state <= engine_store_state;
      half_state  <= engine_half_state;
    end
    half_first <= engine_half_first;
    half_last  <= engine_half_last;
    half_end   <= engine_half_end;
    half_slot  <= engine_half_slot;
    rd_llr     <= engine_rd_llr;
  end

endmodule
