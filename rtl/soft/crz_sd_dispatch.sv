// Window dispatcher for one frame source

module crz_sd_dispatch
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

  localparam int unsigned OFF_W = 8;

  // Window position of the stream
  logic                         in_frame;
  logic          [   WIN_W-1:0] window;
  logic          [   OFF_W-1:0] offset;
  logic          [ENGINE_W-1:0] engine;
  logic                         engine_buffer;
  logic          [ENGINE_W-1:0] prev_engine_q;
  logic                         prev_buffer_q;
  logic          [ENGINE_W-1:0] next_engine;
  logic                         next_buffer;
  logic          [         1:0] slot_q;
  crz_target_t                  target_q;
  crz_sd_param_t                sd_q;

  // Decide what this row starts
  logic                         need_window;
  logic                         take;
  logic                         new_window;
  logic          [   WIN_W-1:0] row_window;
  logic          [   OFF_W-1:0] row_offset;
  logic          [   OFF_W-1:0] prev_offset;

  assign need_window = !in_frame || (offset == OFF_W'(WIN_PAYLOAD) && window != WIN_W'(LAST_WINDOW));
  assign ready = (HOLD && need_window) ? store_state[next_engine][next_buffer] == STORE_EMPTY :
      1'b1;
  assign take = valid && ready && (first || in_frame);
  assign new_window = first || need_window;
  assign row_window = first ? '0 : (new_window ? window + 1'b1 : window);
  assign row_offset = new_window ? '0 : offset;
  assign prev_offset = row_offset + OFF_W'(WIN_PAYLOAD);

  // Allocate the store of a new window
  always_comb begin
    alloc_win.first_win = row_window == '0;
    alloc_win.last_win  = row_window == WIN_W'(LAST_WINDOW);
    alloc_win.llr_slot  = first ? llr_slot : slot_q;
    alloc_win.target    = first ? ctx.target : target_q;
    alloc_win.sd        = first ? ctx.sd : sd_q;
  end

  assign alloc = take && new_window;
  assign alloc_engine = next_engine;
  assign alloc_buffer = next_buffer;
  assign conflict = alloc && store_state[next_engine][next_buffer] != STORE_EMPTY;

  // Write the row into one or two windows
  assign cur_en = take;
  assign cur_engine = new_window ? next_engine : engine;
  assign cur_buffer = new_window ? next_buffer : engine_buffer;
  assign cur_row = ROW_W'(row_offset / LANES);
  assign prev_en = take && row_window != '0 && row_offset < OFF_W'(OVERLAP);
  assign prev_engine = new_window ? engine : prev_engine_q;
  assign prev_buffer = new_window ? engine_buffer : prev_buffer_q;
  assign prev_row = ROW_W'(prev_offset / LANES);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      row_data[lane] = {SOURCE ? apriori[lane] : LLR_W'(0), erase[lane], y[lane]};
    end
  end

  // Mark full windows
  logic end_row;

  assign end_row = row_window == WIN_W'(LAST_WINDOW) &&
      row_offset == OFF_W'(LAST_SPAN / LANES * LANES);
  assign prev_done = prev_en && (last || row_offset + OFF_W'(LANES) == OFF_W'(OVERLAP));
  assign cur_done = take && last;

  // Close both open windows when the frame ends early
  // A short frame comes from a read gate that fell early. The rows that never arrive are read
  // as erased samples, so the windows finish and the sector's LLR stream still ends.
  assign cut = take && last && !end_row;
  assign length_error = take && !last && row_window == WIN_W'(LAST_WINDOW) &&
      row_offset >= OFF_W'(LAST_SPAN / LANES * LANES);

  // Advance the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame      <= 1'b0;
      window        <= '0;
      offset        <= '0;
      engine        <= '0;
      engine_buffer <= 1'b0;
      prev_engine_q <= '0;
      prev_buffer_q <= 1'b0;
      next_engine   <= '0;
      next_buffer   <= SHARED ? SOURCE : 1'b0;
    end else if (take) begin
      in_frame <= !last;
      window   <= row_window;
      offset   <= row_offset + OFF_W'(LANES);
      if (new_window) begin
        engine        <= next_engine;
        engine_buffer <= next_buffer;
        prev_engine_q <= engine;
        prev_buffer_q <= engine_buffer;
        if (next_engine == ENGINE_W'(ENGINES - 1)) begin
          next_engine <= '0;
          next_buffer <= SHARED ? SOURCE : !next_buffer;
        end else begin
          next_engine <= next_engine + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && first) begin
      slot_q   <= llr_slot;
      target_q <= ctx.target;
      sd_q     <= ctx.sd;
    end
  end

endmodule
