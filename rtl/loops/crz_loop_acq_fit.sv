// Acquisition estimator phase and frequency fit

module crz_loop_acq_fit
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
  import crz_loop_fit_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               chan_rst,
    input  logic                               start,
    input  logic                               coarse_found,
    input  logic                               fitting,
    input  logic                               clock_flag,
    input  logic        [INDEX_W-1:0]          index_last,
    input  logic        [INDEX_W-1:0]          first_index,
    input  logic        [INDEX_W-1:0]          fit_end,
    input  logic        [INDEX_W-1:0]          verdict_index,
    input  logic        [        1:0][F_W-1:0] bank_frequency,
    input  logic                               start_bank,
    input  logic signed [    F_W-1:0]          sector_frequency,
    input  logic signed [       19:0]          first_phase,
    input  logic signed [   NU_W-1:0]          stage_d_nu,
    input  logic                               stage_d_like,
    input  logic signed [PHASE_W-1:0]          stage_d_base,
    input  logic signed [    Q_W-1:0]          stage_d_guess,
    output logic signed [PHASE_W-1:0]          estimate_prev,
    output logic                               fit,
    output logic        [       19:0]          fit_target,
    output logic                               freq_load,
    output logic        [       15:0]          freq_value
);

  localparam int unsigned WINDOW = LANES == 8 ? 4 : 8;
  localparam int unsigned FIT_MAX = LANES == 8 ? 40 : 80;
  localparam int unsigned FIT_DELAY = 7;
  localparam int signed FREQUENCY_RANGE = 1536 * LANES;
  localparam int unsigned HALF_CODE = 2 ** 12;
  localparam int unsigned OBSERVATION_W = LANES == 8 ? FIT8_OBSERVATION_W : FIT4_OBSERVATION_W;
  localparam int unsigned MEASURED_W = OBSERVATION_W + 6;
  localparam int unsigned SUM_Y_W = LANES == 8 ? FIT8_SUM_Y_W : FIT4_SUM_Y_W;
  localparam int unsigned SUM_K_W = LANES == 8 ? FIT8_SUM_K_W : FIT4_SUM_K_W;
  localparam int unsigned CANCEL_W = LANES == 8 ? FIT8_CANCEL_W : FIT4_CANCEL_W;
  localparam int unsigned CANCEL_K_W = LANES == 8 ? FIT8_CANCEL_K_W : FIT4_CANCEL_K_W;
  localparam int unsigned COEFFICIENT_W = LANES == 8 ? FIT8_COEFFICIENT_W : FIT4_COEFFICIENT_W;
  localparam int unsigned WEIGHT_W = LANES == 8 ? FIT8_WEIGHT_W : FIT4_WEIGHT_W;
  localparam int unsigned PHASE_SUM_W = LANES == 8 ? FIT8_PHASE_SUM_W : FIT4_PHASE_SUM_W;
  localparam int unsigned FREQUENCY_SUM_W = LANES == 8 ? FIT8_FREQUENCY_SUM_W
      : FIT4_FREQUENCY_SUM_W;
  localparam int unsigned TABLE_W = 28;

  // Product widths, each the full product or the sum that it feeds, whichever is narrower
  localparam int unsigned PHASE_Y_W = min_width(COEFFICIENT_W + SUM_Y_W, PHASE_SUM_W);
  localparam int unsigned PHASE_K_W = min_width(COEFFICIENT_W + SUM_K_W, PHASE_SUM_W);
  localparam int unsigned PHASE_Q_W = min_width(OBSERVATION_W + WEIGHT_W, PHASE_SUM_W);
  localparam int unsigned FREQUENCY_Y_W = min_width(COEFFICIENT_W + SUM_Y_W, FREQUENCY_SUM_W);
  localparam int unsigned FREQUENCY_K_W = min_width(COEFFICIENT_W + SUM_K_W, FREQUENCY_SUM_W);
  localparam int unsigned FREQUENCY_Q_W = min_width(OBSERVATION_W + WEIGHT_W, FREQUENCY_SUM_W);

  function automatic int unsigned min_width(int unsigned a, int unsigned b);
    return a < b ? a : b;
  endfunction

  logic flush;
  logic signed [PHASE_W-1:0] estimate;
  logic signed [PHASE_W-1:0] frequency_fit;

  logic fit_data;
  logic [INDEX_W-1:0] fit_time;
  logic [6:0] fit_count;
  logic signed [OBSERVATION_W-1:0] observation;
  logic signed [CANCEL_W-1:0] cancel_q[2];
  logic [INDEX_W-1:0] cancel_time[2];
  logic cancel_fit[2];
  logic signed [SUM_Y_W-1:0] sum_y;
  logic signed [SUM_K_W-1:0] sum_k;
  logic signed [CANCEL_K_W-1:0] cancel_k;
  logic signed [SUM_Y_W-1:0] base_y;
  logic signed [SUM_K_W-1:0] base_k;
  logic signed [PHASE_SUM_W-1:0] phase_sum;
  logic signed [FREQUENCY_SUM_W-1:0] frequency_sum;
  logic [INDEX_W-1:0] index_next;
  logic [INDEX_W-1:0] index_ahead;
  logic [INDEX_W-1:0] fit_time_ahead;
  logic [6:0] fit_limit_ahead;
  logic signed [COEFFICIENT_W-1:0] phase_y;
  logic signed [COEFFICIENT_W-1:0] phase_k;
  logic signed [COEFFICIENT_W-1:0] frequency_y;
  logic signed [COEFFICIENT_W-1:0] frequency_k;
  logic signed [WEIGHT_W-1:0] phase_weight;
  logic signed [WEIGHT_W-1:0] frequency_weight;
  logic signed [PHASE_W-1:0] landing_prior;
  logic signed [PHASE_W-1:0] landing_prior_start;
  logic fit_clock;
  logic freq_clock;

  assign flush = !rst_n || chan_rst;

  // Stage E: observation of this clock, running sums and the fit. The clocks are counted from
  // the index register, because every clock that uses the count is free of a start.
  assign fit_time = index_next - first_index;
  assign fit_data = fitting && !start && index_next <= fit_end
      && index_next >= first_index + INDEX_W'(FIT_DELAY);
  assign fit_count = 7'(fit_time - INDEX_W'(FIT_DELAY - 1));

  // Take the observation modulo 2^MEASURED_W, which is exact because an accepted one fits
  always_comb begin
    logic signed [OBSERVATION_W-1:0] measured;
    measured = OBSERVATION_W'((MEASURED_W'(stage_d_nu) + MEASURED_W'(stage_d_base)) >>> 6);
    observation = stage_d_like ? measured : OBSERVATION_W'(stage_d_guess);
  end

  always_ff @(posedge clk) begin
    if (flush || start) begin
      cancel_fit[0] <= 1'b0;
      cancel_fit[1] <= 1'b0;
    end else begin
      cancel_fit[0] <= fit_data;
      cancel_fit[1] <= cancel_fit[0];
    end
    cancel_q[0] <= CANCEL_W'(stage_d_guess) - CANCEL_W'(observation);
    cancel_time[0] <= fit_time;
    cancel_q[1] <= cancel_q[0];
    cancel_time[1] <= cancel_time[0];
    cancel_k <= cancel_q[0] * $signed({1'b0, cancel_time[0]});
  end

  // Look up the next clock's fit coefficients. A start is left out of the clock count, because
  // the clock after a start is never a fit clock.
  assign index_next = index_last == INDEX_W'(INDEX_MAX) ? index_last : index_last + 1'b1;
  assign index_ahead = index_next == INDEX_W'(INDEX_MAX) ? index_next : index_next + 1'b1;
  assign fit_time_ahead = index_ahead - first_index;
  assign fit_limit_ahead = fit_limit_of(7'(fit_time_ahead - INDEX_W'(FIT_DELAY - 1)));

  // The weights fold the observation's two products into one, so stage E multiplies the
  // observation once. They hold only in a fit clock, which never follows a start or a coarse find.
  always_ff @(posedge clk) begin
    logic signed [COEFFICIENT_W-1:0] row_a;
    logic signed [COEFFICIENT_W-1:0] row_b;
    logic signed [COEFFICIENT_W-1:0] row_cf;
    logic signed [COEFFICIENT_W-1:0] row_df;
    logic signed [INDEX_W:0] time_ahead;
    row_a = COEFFICIENT_W'(fit_a(fit_limit_ahead));
    row_b = COEFFICIENT_W'(fit_b(fit_limit_ahead));
    row_cf = COEFFICIENT_W'(fit_cf(fit_limit_ahead));
    row_df = COEFFICIENT_W'(fit_df(fit_limit_ahead));
    time_ahead = $signed({1'b0, fit_time_ahead});
    phase_y <= row_a;
    phase_k <= row_b;
    frequency_y <= row_cf;
    frequency_k <= row_df;
    phase_weight <= WEIGHT_W'(row_a) + row_b * time_ahead;
    frequency_weight <= WEIGHT_W'(row_cf) + row_df * time_ahead;
  end

  function automatic logic [6:0] fit_limit_of(logic [6:0] count);
    return count > 7'(FIT_MAX) ? 7'(FIT_MAX) : count;
  endfunction

  // Take a clock whose flags came in late out of the sums
  always_comb begin
    base_y = sum_y;
    base_k = sum_k;
    if (cancel_fit[1] && clock_flag) begin
      base_y += SUM_Y_W'(cancel_q[1]);
      base_k += SUM_K_W'(cancel_k);
    end
  end

  // Split the sums around the observation. Every product is formed at its own width, and both
  // sums modulo 2^PHASE_SUM_W and 2^FREQUENCY_SUM_W, which is exact because neither true sum can
  // leave its range.
  always_comb begin
    logic signed [PHASE_Y_W-1:0] phase_part_y;
    logic signed [PHASE_K_W-1:0] phase_part_k;
    logic signed [PHASE_Q_W-1:0] phase_part_q;
    logic signed [FREQUENCY_Y_W-1:0] frequency_part_y;
    logic signed [FREQUENCY_K_W-1:0] frequency_part_k;
    logic signed [FREQUENCY_Q_W-1:0] frequency_part_q;
    phase_part_y = phase_y * base_y;
    phase_part_k = phase_k * base_k;
    phase_part_q = observation * phase_weight;
    frequency_part_y = frequency_y * base_y;
    frequency_part_k = frequency_k * base_k;
    frequency_part_q = observation * frequency_weight;
    phase_sum = PHASE_SUM_W'(phase_part_y) + PHASE_SUM_W'(phase_part_k)
        + PHASE_SUM_W'(phase_part_q);
    frequency_sum = FREQUENCY_SUM_W'(frequency_part_y) + FREQUENCY_SUM_W'(frequency_part_k)
        + FREQUENCY_SUM_W'(frequency_part_q);
  end

  always_ff @(posedge clk) begin
    if (flush || start || coarse_found) begin
      sum_y <= '0;
      sum_k <= '0;
      estimate <= '0;
      estimate_prev <= '0;
      frequency_fit <= '0;
    end else begin
      estimate_prev <= estimate;
      if (fit_data) begin
        sum_y <= base_y + SUM_Y_W'(observation);
        sum_k <= base_k + observation * $signed({1'b0, fit_time});
        estimate <= PHASE_W'(phase_sum >>> 18);
        frequency_fit <= PHASE_W'(frequency_sum >>> 18);
      end
    end
  end

  function automatic logic signed [TABLE_W-1:0] fit_a(logic [6:0] count);
    return LANES == 8 ? FIT8_A[count[5:0]] : FIT4_A[count];
  endfunction
  function automatic logic signed [TABLE_W-1:0] fit_b(logic [6:0] count);
    return LANES == 8 ? FIT8_B[count[5:0]] : FIT4_B[count];
  endfunction
  function automatic logic signed [TABLE_W-1:0] fit_cf(logic [6:0] count);
    return LANES == 8 ? FIT8_CF[count[5:0]] : FIT4_CF[count];
  endfunction
  function automatic logic signed [TABLE_W-1:0] fit_df(logic [6:0] count);
    return LANES == 8 ? FIT8_DF[count[5:0]] : FIT4_DF[count];
  endfunction

  // Phase target for the timing loop and the frequency handed over at the end of the fit
  assign fit_clock = fitting && !start && index_next >= first_index + INDEX_W'(FIT_DELAY)
      && index_next <= fit_end + 1'b1;
  assign freq_clock = fit_clock && index_next == fit_end + 1'b1;

  // Compute the next clock's landing prior for every case and pick one. The start, the bank
  // and the coarse find arrive late in the clock, so they only choose among the products.
  always_ff @(posedge clk) begin
    logic signed [PHASE_W-1:0] zone_prior[2];
    logic signed [PHASE_W-1:0] zone_prior_start[2];
    for (int b = 0; b < 2; b++) begin
      zone_prior[b] =
          prior_phase(bank_frequency[b], (INDEX_W + 1)'(6) - (INDEX_W + 1)'(first_index), WINDOW);
      zone_prior_start[b] =
          prior_phase(bank_frequency[b], (INDEX_W + 1)'(5) - (INDEX_W + 1)'(first_index), WINDOW);
    end
    if (flush) begin
      landing_prior <= '0;
      landing_prior_start <= '0;
    end else if (start) begin
      landing_prior <= zone_prior[start_bank];
      landing_prior_start <= zone_prior_start[start_bank];
    end else if (coarse_found) begin
      landing_prior <= prior_phase(
          sector_frequency, (INDEX_W + 1)'(index_ahead) + 5 - (INDEX_W + 1)'(verdict_index), WINDOW
      );
      landing_prior_start <= prior_phase(
          sector_frequency, (INDEX_W + 1)'(5) - (INDEX_W + 1)'(verdict_index), WINDOW
      );
    end else begin
      landing_prior <= prior_phase(
          sector_frequency, (INDEX_W + 1)'(index_ahead) + 5 - (INDEX_W + 1)'(first_index), WINDOW
      );
      landing_prior_start <= prior_phase(
          sector_frequency, (INDEX_W + 1)'(5) - (INDEX_W + 1)'(first_index), WINDOW
      );
    end
  end

  // Take the landing prior from the look-ahead, which covers a start in the next clock too
  always_comb begin
    logic signed [19:0] base;
    logic signed [PHASE_W-1:0] handover;
    base = 20'(HALF_CODE) - first_phase - 20'(estimate);
    fit_target = start ? base + 20'(landing_prior_start) : base + 20'(landing_prior);
    handover = PHASE_W'(sector_frequency) - frequency_fit;
    freq_value = handover > PHASE_W'(FREQUENCY_RANGE) ? 16'(FREQUENCY_RANGE)
        : handover < -PHASE_W'(FREQUENCY_RANGE) ? 16'(-FREQUENCY_RANGE) : 16'(handover);
  end

  assign fit = fit_clock;
  assign freq_load = freq_clock;

endmodule
