// Window stores and LLR halves of one engine

module crz_sd_window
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
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic          [            1:0]                            alloc,
    input  crz_sd_win_t   [            1:0]                            alloc_win,
    input  logic          [            1:0]                            complete,
    input  logic          [            1:0]                            complete_cut,
    input  logic          [            1:0]                            complete_end,
    input  logic          [            1:0][  ROW_W-1:0]               complete_row,
    input  logic          [            1:0]                            wr_en,
    input  logic          [            1:0][  ROW_W-1:0]               wr_row,
    input  logic          [            1:0][  LANES-1:0][SAMPLE_W-1:0] wr_data,
    output crz_sd_store_e [            1:0]                            store_state,
    output crz_sd_half_e  [            1:0]                            half_state,
    output logic          [            1:0]                            half_first,
    output logic          [            1:0]                            half_last,
    output logic          [            1:0]                            half_end,
    output logic          [            1:0][        1:0]               half_slot,
    input  logic          [            1:0]                            rd_free,
    input  logic          [            1:0][OUT_ROW_W:0]               rd_row,
    output logic          [            1:0][  LANES-1:0][   LLR_W-1:0] rd_llr,
    output crz_sd_tag_t                                                read_tag,
    output logic          [            1:0][   EQ_W-1:0]               pair_y,
    output logic          [            1:0]                            pair_erase,
    output logic          [            1:0][  LLR_W-1:0]               pair_apriori,
    output crz_target_t                                                win_target,
    output crz_np_entry_t [NP_PATTERNS-1:0]                            win_np,
    input  crz_sd_tag_t                                                bm_tag,
    output crz_sd_tag_t                                                acs_tag,
    // The tag carries every field to the end of the pipeline, where only a few are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  crz_sd_tag_t                                                sova_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [            1:0]                            sova_bit,
    input  logic          [            1:0][  REL_W-1:0]               sova_rel
);

  localparam int unsigned DELAY = (FIRST_OUT_STEP / 2);
  localparam logic signed [LLR_W+1:0] TOTAL_MAX = (LLR_W + 2)'(LLR_MAX);

  // Window stores
  logic        [1:0][ROWS-1:0][LANES-1:0][SAMPLE_W-1:0] store;
  crz_sd_win_t [1:0]                                    store_win;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (wr_en[b]) begin
        store[b][wr_row[b]] <= wr_data[b];
      end
      if (alloc[b]) begin
        store_win[b] <= alloc_win[b];
      end
    end
  end

  // Note where the frame ended
  logic [1:0]            store_cut;
  logic [1:0]            store_end;
  logic [1:0][ROW_W-1:0] store_last_row;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n) begin
        store_cut[b] <= 1'b0;
        store_end[b] <= 1'b0;
        store_last_row[b] <= '0;
      end else if (complete[b]) begin
        store_cut[b] <= complete_cut[b];
        store_end[b] <= complete_end[b];
        store_last_row[b] <= complete_row[b];
      end else if (alloc[b]) begin
        store_cut[b] <= 1'b0;
        store_end[b] <= 1'b0;
      end
    end
  end

  // Choose the next window
  logic              running;
  logic              buffer;
  logic              next_buffer;
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] last_step;
  logic              can_start;
  logic              start_buffer;
  logic              read_done;

  always_comb begin
    if (SHARED) begin
      logic live_ok;
      logic replay_ok;
      live_ok = store_state[0] == STORE_FULL && half_state[0] == HALF_FREE;
      replay_ok = store_state[1] == STORE_FULL && half_state[1] == HALF_FREE &&
          store_state[0] == STORE_EMPTY;
      can_start = !running && (live_ok || replay_ok);
      start_buffer = !live_ok;
    end else begin
      can_start = !running && store_state[next_buffer] == STORE_FULL &&
          half_state[next_buffer] == HALF_FREE;
      start_buffer = next_buffer;
    end
  end

  assign read_done = running && step == last_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running     <= 1'b0;
      buffer      <= 1'b0;
      next_buffer <= 1'b0;
      step        <= '0;
      last_step   <= '0;
    end else if (can_start) begin
      running <= 1'b1;
      buffer <= start_buffer;
      next_buffer <= !start_buffer;
      step <= '0;
      last_step   <= store_win[start_buffer].last_win ? STEP_W'(STEPS_LAST - 1) :
          STEP_W'(STEPS_FULL - 1);
    end else if (running) begin
      step <= step + 1'b1;
      if (read_done) begin
        running <= 1'b0;
      end
    end
  end

  // Track the stores
  logic [1:0] finish_write;

  for (genvar b = 0; b < 2; b++) begin : g_state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        store_state[b] <= STORE_EMPTY;
      end else if (alloc[b]) begin
        store_state[b] <= complete[b] ? STORE_FULL : STORE_FILL;
      end else if (complete[b]) begin
        store_state[b] <= STORE_FULL;
      end else if (can_start && start_buffer == b) begin
        store_state[b] <= STORE_BUSY;
      end else if (read_done && buffer == b) begin
        store_state[b] <= STORE_EMPTY;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        half_state[b] <= HALF_FREE;
      end else if (can_start && start_buffer == b) begin
        half_state[b] <= HALF_WRITE;
      end else if (finish_write[b]) begin
        half_state[b] <= HALF_READY;
      end else if (rd_free[b]) begin
        half_state[b] <= HALF_FREE;
      end
    end

    always_ff @(posedge clk) begin
      if (can_start && start_buffer == b) begin
        half_first[b] <= store_win[b].first_win;
        half_last[b]  <= store_win[b].last_win;
        half_end[b]   <= store_end[b];
        half_slot[b]  <= store_win[b].llr_slot;
      end
    end
  end

  // Read one pair of samples
  logic                                    win_first;
  logic                                    win_last;
  crz_sd_param_t                           win_sd;
  logic          [LANES-1:0][SAMPLE_W-1:0] row_data;
  logic          [      1:0][SAMPLE_W-1:0] pair;
  logic          [ROW_W-1:0]               read_row;
  logic                                    missing;

  assign win_first = store_win[buffer].first_win;
  assign win_last = store_win[buffer].last_win;
  assign win_target = store_win[buffer].target;
  assign win_sd = store_win[buffer].sd;
  assign win_np = win_sd.np;
  assign read_row = ROW_W'((2 * step) / LANES);
  assign row_data = store[buffer][read_row];
  assign missing = store_cut[buffer] && read_row > store_last_row[buffer];

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      int pos;
      pos = 2 * int'(step) + j;
      pair[j] = row_data[(2*step+j)%LANES];
      pair_y[j] = pair[j][EQ_W-1:0];
      pair_erase[j] = pair[j][EQ_W];
      pair_apriori[j] = pair[j][SAMPLE_W-1:EQ_W+1];
      if ((win_first && pos < WIN_WARMUP) || (win_last && pos >= POSTAMBLE_START)) begin
        pair_apriori[j] = '0;
      end

      // Erase samples after an early frame end
      if (missing) begin
        pair_y[j] = '0;
        pair_erase[j] = 1'b1;
        pair_apriori[j] = '0;
      end
    end
  end

  // Delay the erasures and a-priori values to the leaving positions
  logic [DELAY-1:0][1:0]            delay_erase;
  logic [DELAY-1:0][1:0][LLR_W-1:0] delay_apriori;

  always_ff @(posedge clk) begin
    if (running) begin
      delay_erase[0]   <= pair_erase;
      delay_apriori[0] <= pair_apriori;
      for (int i = 1; i < DELAY; i++) begin
        delay_erase[i]   <= delay_erase[i-1];
        delay_apriori[i] <= delay_apriori[i-1];
      end
    end
  end

  always_comb begin
    read_tag.valid = running;
    read_tag.start = step == '0;
    read_tag.finish = read_done;
    read_tag.first_win = win_first;
    read_tag.last_win = win_last;
    read_tag.half = buffer;
    read_tag.step = step;
    read_tag.shift = (win_sd.llr_shift > 4'(SHIFT_MAX)) ? 3'(SHIFT_MAX) : win_sd.llr_shift[2:0];
    read_tag.out_erase = delay_erase[DELAY-1];
    read_tag.out_apriori = delay_apriori[DELAY-1];
  end

  // Carry the tag past the add-compare-select
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acs_tag.valid <= 1'b0;
    end else begin
      acs_tag.valid <= bm_tag.valid;
    end
    acs_tag.start       <= bm_tag.start;
    acs_tag.finish      <= bm_tag.finish;
    acs_tag.first_win   <= bm_tag.first_win;
    acs_tag.last_win    <= bm_tag.last_win;
    acs_tag.half        <= bm_tag.half;
    acs_tag.step        <= bm_tag.step;
    acs_tag.shift       <= bm_tag.shift;
    acs_tag.out_erase   <= bm_tag.out_erase;
    acs_tag.out_apriori <= bm_tag.out_apriori;
  end

  // Form the output LLRs
  logic [1:0][PAIRS-1:0][1:0][LLR_W-1:0] llr_store;
  logic [1:0][LLR_W-1:0]                 llr_pair;
  logic                                  pair_write;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      logic signed [LLR_W-1:0] apriori;
      logic signed [LLR_W+1:0] total;
      apriori = sova_tag.out_apriori[j];
      if (apriori == -32) begin
        apriori = -31;
      end
      total = sova_bit[j] ? -(LLR_W + 2)'(sova_rel[j]) : (LLR_W + 2)'(sova_rel[j]);
      total = total - (LLR_W + 2)'(apriori);
      if (sova_tag.out_erase[j]) begin
        llr_pair[j] = '0;
      end else if (total > TOTAL_MAX) begin
        llr_pair[j] = LLR_W'(LLR_MAX);
      end else if (total < -TOTAL_MAX) begin
        llr_pair[j] = LLR_W'(-LLR_MAX);
      end else begin
        llr_pair[j] = total[LLR_W-1:0];
      end
    end
  end

  assign pair_write = sova_tag.valid && sova_tag.step >= STEP_W'(FIRST_OUT_STEP);

  always_ff @(posedge clk) begin
    if (pair_write) begin
      llr_store[sova_tag.half][PAIR_W'(sova_tag.step-FIRST_OUT_STEP)] <= llr_pair;
    end
  end

  always_comb begin
    finish_write = '0;
    finish_write[sova_tag.half] = sova_tag.valid && sova_tag.finish;
  end

  // Read out rows for the reorder stage
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [PAIR_W:0] index;
        index = (PAIR_W + 1)'(rd_row[h] * (LANES / 2) + lane / 2);
        rd_llr[h][lane] = (index < (PAIR_W + 1)'(PAIRS)) ? llr_store[h][index[PAIR_W-1:0]][lane%2] : '0;
      end
    end
  end

endmodule
