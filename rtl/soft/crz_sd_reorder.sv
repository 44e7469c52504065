// LLR reorder for one source

module crz_sd_reorder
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

  // Wait for the next window in order
  logic               ready;
  logic               last_win;
  logic               last_row;
  logic [OUT_ROW_W:0] rd_row_q;

  assign rd_row = rd_row_q;
  assign ready = half_state[rd_engine][rd_half] == HALF_READY;
  assign last_win = half_last[rd_engine][rd_half];
  assign last_row = last_win ? rd_row_q == (OUT_ROW_W + 1)'(LAST_ROWS - 1) :
      rd_row_q == (OUT_ROW_W + 1)'(OUT_ROWS - 1);
  assign rd_free = ready && last_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_engine <= '0;
      rd_half   <= SHARED ? SOURCE : 1'b0;
      rd_row_q  <= '0;
    end else if (ready) begin
      if (last_row) begin
        rd_row_q <= '0;
        if (rd_engine == ENGINE_W'(ENGINES - 1)) begin
          rd_engine <= '0;
          rd_half   <= SHARED ? SOURCE : !rd_half;
        end else begin
          rd_engine <= rd_engine + 1'b1;
        end
      end else begin
        rd_row_q <= rd_row_q + 1'b1;
      end
    end
  end

  // Send one row of LLRs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
      out_llr   <= '0;
      out_slot  <= '0;
    end else begin
      out_valid <= ready;
      out_first <= ready && half_first[rd_engine][rd_half] && rd_row_q == '0;
      out_last  <= ready && half_end[rd_engine][rd_half] && last_row;
      out_slot  <= ready ? half_slot[rd_engine][rd_half] : '0;
      for (int lane = 0; lane < LANES; lane++) begin
        int pos;
        pos = int'(rd_row_q) * LANES + lane;
        out_llr[lane] <= (ready && (!last_win || pos < int'(2 * PAIRS_LAST))) ?
            rd_llr[rd_engine][rd_half][lane] : '0;
      end
    end
  end

endmodule
