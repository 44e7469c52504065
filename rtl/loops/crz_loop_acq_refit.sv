// Acquisition estimator second fit pass

module crz_loop_acq_refit
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
  import crz_loop_fit_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     chan_rst,
    input  logic                                     start,
    input  logic                                     start_frozen,
    input  logic                                     coarse_found,
    input  logic                                     fitting,
    input  logic                                     clock_flag,
    input  logic        [      LANES-1:0][ADC_W-1:0] next_data,
    input  logic        [    INDEX_W-1:0]            index_last,
    input  logic        [    INDEX_W-1:0]            first_index,
    input  logic        [    INDEX_W-1:0]            fit_end,
    input  logic        [  APPLIED_W-1:0]            applied_code,
    input  logic signed [        F_W-1:0]            sector_frequency,
    input  logic signed [           19:0]            first_phase,
    input  logic signed [       NU_W-1:0]            stage_d_nu,
    input  logic                                     stage_d_like,
    input  logic signed [    PHASE_W-1:0]            stage_d_base,
    output logic                                     refit_load,
    output logic        [           15:0]            refit_value
);

  localparam int unsigned GROUPS = LANES / 4;
  localparam int unsigned WINDOW = 8 / GROUPS;
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW);
  localparam int unsigned LAST_COARSE = LANES == 8 ? 39 : 87;
  localparam int unsigned STORE_SIZE = LANES == 8 ? 8 : 16;
  localparam int unsigned STORE_LAST = LAST_COARSE - 2 * WINDOW - 1;
  localparam int unsigned ADDRESS_W = $clog2(STORE_SIZE);
  localparam int unsigned SLOT_W = ADDRESS_W + 1;
  localparam int unsigned FIT_DELAY = 7;
  localparam int unsigned PRIOR = LANES == 8 ? 28 : 225;
  localparam int signed FREQUENCY_RANGE = 1536 * LANES;
  localparam int unsigned OBSERVATION_W = LANES == 8 ? FIT8_OBSERVATION_W : FIT4_OBSERVATION_W;
  localparam int unsigned APPLIED_DEPTH = 8;
  localparam logic signed [20:0] CENTRE_OFFSET = 21'(WINDOW - 1);
  localparam int unsigned MARK_MERGE = LANES == 8 ? 0 : 2;
  localparam int unsigned MARK_CLEAR = LANES == 8 ? 2 : 4;
  localparam int unsigned MARK_SPAN = LANES == 8 ? 9 : 18;
  localparam int unsigned MARK_DELAY = WINDOW - 2;

  // Widths of the sums and of the slope, from at most 52 (8 lanes) or 104 (4 lanes) clocks of
  // |k| up to 47 or 95 and observations of OBSERVATION_W bits
  localparam int unsigned COUNT_W = LANES == 8 ? 7 : 8;
  localparam int unsigned TIME_W = LANES == 8 ? 8 : 9;
  localparam int unsigned SQUARE_W = LANES == 8 ? 12 : 14;
  localparam int unsigned TIME_SUM_W = LANES == 8 ? 14 : 16;
  localparam int unsigned SQUARE_SUM_W = LANES == 8 ? 18 : 21;
  localparam int unsigned VALUE_SUM_W = LANES == 8 ? 24 : 26;
  localparam int unsigned MOMENT_W = OBSERVATION_W + TIME_W;
  localparam int unsigned MOMENT_SUM_W = LANES == 8 ? 30 : 33;
  localparam int unsigned NUMERATOR_W = LANES == 8 ? 36 : 40;
  localparam int unsigned DENOMINATOR_W = LANES == 8 ? 24 : 28;
  localparam int unsigned EXPONENT_W = $clog2(DENOMINATOR_W);
  localparam int unsigned INVERSE_W = 9;
  localparam int unsigned SLOPE_W = NUMERATOR_W + INVERSE_W;
  localparam int unsigned ENERGY_W = CLOCK_W + 6;

  typedef struct packed {
    logic signed [19:0] phase;
    logic [CLOCK_W-1:0] energy;
    logic [INDEX_W-1:0] index;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic signed [TIME_W-1:0] time_from;
    logic signed [13:0] value;
  } point_t;

  typedef struct packed {
    logic valid;
    logic signed [TIME_W-1:0] time_from;
    logic signed [13:0] value;
    logic [SQUARE_W-1:0] square;
    logic signed [MOMENT_W-1:0] moment;
  } term_t;

  logic flush;
  logic [INDEX_W-1:0] index_next;
  logic [INDEX_W-1:0] index_here;
  logic measured;
  logic measured_now;
  logic coarse_seen;

  logic signed [CLOCK_W-1:0] next_i;
  logic signed [CLOCK_W-1:0] next_q;
  logic [CLOCK_W-1:0] next_e;
  logic [CLOCK_W-1:0] next_r;
  logic next_shaped;
  logic signed [CLOCK_W-1:0] now_i;
  logic signed [CLOCK_W-1:0] now_q;
  logic [CLOCK_W-1:0] now_e;
  logic [CLOCK_W-1:0] now_r;
  logic now_shaped;
  logic [CLOCK_W-1:0] energy_hist[WINDOW+1];
  logic [ENERGY_W-1:0] coarse_energy;

  cordic_t cordic[4];
  logic clock_live[4];
  logic clock_clean[4];
  logic [CLOCK_W-1:0] clock_energy[4];
  logic [INDEX_W-1:0] clock_index[4];
  logic [APPLIED_W-1:0] applied_hist[APPLIED_DEPTH];
  entry_t clock_entry;
  logic clock_kept;
  entry_t recent[2];
  logic recent_valid[2];

  entry_t store[STORE_SIZE];
  logic [SLOT_W-1:0] store_count;

  logic late_live[MARK_DELAY];
  logic late_clean[MARK_DELAY];
  logic [INDEX_W-1:0] late_index[MARK_DELAY];
  logic [1:0] clean_run;
  logic [1:0] run_count;
  logic [INDEX_W-1:0] run_first;
  logic mark_found;
  logic [INDEX_W-1:0] mark_index;
  logic [INDEX_W-1:0] mark_last;
  logic [INDEX_W:0] mark_limit;
  logic bridge_clear;
  logic bridge_follow;

  logic [INDEX_W-1:0] replay_slot;
  logic replay_read;
  entry_t replay_entry;
  logic replay_valid;
  point_t replay_point;
  point_t bridge_point;
  term_t replay_term;
  term_t bridge_term;

  logic fit_data;
  logic fit_valid;
  logic signed [OBSERVATION_W-1:0] fit_value;
  logic [INDEX_W-1:0] fit_time;
  logic fit_add;
  logic signed [OBSERVATION_W-1:0] fit_add_value;
  logic [INDEX_W-1:0] fit_add_time;
  logic [SQUARE_W-1:0] fit_square;
  logic signed [MOMENT_W-1:0] fit_moment;

  logic [COUNT_W-1:0] sum_count;
  logic signed [TIME_SUM_W-1:0] sum_time;
  logic [SQUARE_SUM_W-1:0] sum_square;
  logic signed [VALUE_SUM_W-1:0] sum_value;
  logic signed [MOMENT_SUM_W-1:0] sum_moment;

  logic finish;
  logic stage_valid[6];
  logic signed [NUMERATOR_W-1:0] product_moment;
  logic signed [NUMERATOR_W-1:0] product_value;
  logic [DENOMINATOR_W-1:0] product_square;
  logic [DENOMINATOR_W-1:0] product_time;
  logic signed [NUMERATOR_W-1:0] numerator;
  logic [DENOMINATOR_W-1:0] denominator;
  logic [EXPONENT_W-1:0] exponent;
  logic [7:0] mantissa;
  logic [INVERSE_W-1:0] inverse;
  logic [EXPONENT_W-1:0] exponent_pipe[2];
  logic signed [NUMERATOR_W-1:0] numerator_pipe[2];
  logic signed [SLOPE_W-1:0] slope;
  logic [15:0] value;

  assign flush = !rst_n || chan_rst;

  // Index of this clock's adc samples
  assign index_next = index_last == INDEX_W'(INDEX_MAX) ? index_last : index_last + 1'b1;
  assign index_here = start ? '0 : index_next;

  // Keep the clocks of a sector that is measured, and the coarse find of the sector
  assign measured_now = start ? !start_frozen : measured;

  always_ff @(posedge clk) begin
    if (flush) begin
      measured <= 1'b0;
      coarse_seen <= 1'b0;
    end else begin
      measured <= measured_now;
      coarse_seen <= !start && (coarse_seen || coarse_found);
    end
  end

  // Sum the quadrature pairs of the next clock's groups
  always_comb begin
    next_i = '0;
    next_q = '0;
    next_e = '0;
    next_r = '0;
    next_shaped = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      group_sum_t sum;
      sum = group_sum(next_data[4*g+:4]);
      next_shaped &= sum.shaped;
      next_i += CLOCK_W'(sum.i);
      next_q += CLOCK_W'(sum.q);
      next_e += sum.e;
      next_r += sum.r;
    end
  end

  always_ff @(posedge clk) begin
    now_i <= next_i;
    now_q <= next_q;
    now_e <= next_e;
    now_r <= next_r;
    now_shaped <= next_shaped;
  end

  // Sum the energy of the coarse window from the clocks that it covers
  always_ff @(posedge clk) begin
    energy_hist[0] <= now_e;
    for (int n = 1; n <= WINDOW; n++) energy_hist[n] <= energy_hist[n-1];
    if (coarse_found) begin
      logic [ENERGY_W-1:0] total;
      total = '0;
      for (int n = 1; n <= WINDOW; n++) total += ENERGY_W'(energy_hist[n]);
      coarse_energy <= total;
    end
  end

  // Start from the sums or their negation, whichever lies in the right half plane
  function automatic cordic_t cordic_start(logic signed [CLOCK_W-1:0] i,
                                           logic signed [CLOCK_W-1:0] q);
    cordic_t state;
    if (!i[CLOCK_W-1]) begin
      state.x = CORDIC_W'(i) <<< 3;
      state.y = CORDIC_W'(q) <<< 3;
      state.z = '0;
    end else begin
      state.x = -(CORDIC_W'(i) <<< 3);
      state.y = -(CORDIC_W'(q) <<< 3);
      state.z = ANGLE_W'(4096);
    end
    return state;
  endfunction

  // Take the angle of every clock with its own tests, the sign test included, and its flag
  always_ff @(posedge clk) begin
    logic [CLOCK_W:0] spread;
    spread = (CLOCK_W + 1)'(now_i[CLOCK_W-1] ? -now_i : now_i)
        + (CLOCK_W + 1)'(now_q[CLOCK_W-1] ? -now_q : now_q);
    cordic[0] <= rotate(rotate(cordic_start(now_i, now_q), 0), 1);
    for (int s = 1; s < 4; s++) cordic[s] <= rotate(rotate(cordic[s-1], 2 * s), 2 * s + 1);
    clock_clean[0] <= clock_like(now_e, now_r, GROUPS) && now_shaped
        && (CLOCK_W + 4)'(spread) << 3 >= ((CLOCK_W + 4)'(now_e) << 3) - (CLOCK_W + 4)'(now_e);
    clock_clean[1] <= clock_clean[0];
    clock_clean[2] <= clock_clean[1] && !clock_flag;
    clock_clean[3] <= clock_clean[2];
    clock_energy[0] <= now_e;
    clock_index[0] <= index_here;
    for (int s = 1; s < 4; s++) begin
      clock_energy[s] <= clock_energy[s-1];
      clock_index[s] <= clock_index[s-1];
    end
  end

  // A start drops the clocks of the sector before it that are still on their way
  always_ff @(posedge clk) begin
    if (flush) begin
      clock_live <= '{default: 1'b0};
    end else begin
      clock_live[0] <= measured_now;
      for (int s = 1; s < 4; s++) clock_live[s] <= clock_live[s-1] && !start;
    end
  end

  always_ff @(posedge clk) begin
    applied_hist[0] <= applied_code;
    for (int n = 1; n < APPLIED_DEPTH; n++) applied_hist[n] <= applied_hist[n-1];
  end

  // Take the phase of the channel, the angle less the phase applied to the clock's samples
  always_comb begin
    logic signed [19:0] angle;
    angle = $signed({~cordic[3].z[10], cordic[3].z[9:0], 9'b0});
    clock_entry.phase = angle - $signed({applied_hist[APPLIED_DEPTH-1][6:0], 13'b0});
    clock_entry.energy = clock_energy[3];
    clock_entry.index = clock_index[3];
    clock_kept = clock_live[3] && clock_clean[3] && !start;
  end

  // Store the first clean clocks up to STORE_LAST
  always_ff @(posedge clk) begin
    if (flush || start) begin
      store_count <= '0;
    end else if (clock_kept && clock_index[3] <= INDEX_W'(STORE_LAST)
                 && store_count < SLOT_W'(STORE_SIZE)) begin
      store[store_count[ADDRESS_W-1:0]] <= clock_entry;
      store_count <= store_count + 1'b1;
    end
  end

  // Delay the clean test of each clock until the coarse window is known, so the clocks of the
  // window itself never reach the search below
  always_ff @(posedge clk) begin
    if (flush || start) begin
      late_live <= '{default: 1'b0};
    end else begin
      late_live[0] <= clock_live[3];
      for (int n = 1; n < MARK_DELAY; n++) late_live[n] <= late_live[n-1];
    end
    late_clean[0] <= clock_clean[3];
    late_index[0] <= clock_index[3];
    for (int n = 1; n < MARK_DELAY; n++) begin
      late_clean[n] <= late_clean[n-1];
      late_index[n] <= late_index[n-1];
    end
  end

  // Find the last run of at least two unclean clocks ahead of the coarse window. Clean stretches
  // of up to MARK_MERGE clocks stay inside a run, so the clean clocks inside mark A at 4 lanes do
  // not split it, and a single unclean clock in the noise starts no run.
  always_ff @(posedge clk) begin
    if (flush || start) begin
      clean_run <= 2'(MARK_MERGE + 1);
      run_count <= '0;
      mark_found <= 1'b0;
    end else if (late_live[MARK_DELAY-1] && !coarse_seen) begin
      if (late_clean[MARK_DELAY-1]) begin
        if (clean_run <= 2'(MARK_MERGE)) clean_run <= clean_run + 1'b1;
      end else begin
        logic opens;
        logic [1:0] count;
        opens = clean_run > 2'(MARK_MERGE);
        count = opens ? 2'd1 : run_count == 2'd2 ? 2'd2 : run_count + 1'b1;
        clean_run <= '0;
        run_count <= count;
        if (opens) run_first <= late_index[MARK_DELAY-1];
        if (count == 2'd2) begin
          mark_found <= 1'b1;
          mark_index <= opens ? late_index[MARK_DELAY-1] : run_first;
          mark_last <= late_index[MARK_DELAY-1];
        end
      end
    end
  end

  // A run of more than MARK_SPAN clocks holds a defect as well as mark A, so only the clocks
  // inside it are kept out
  always_ff @(posedge clk) begin
    mark_limit <= (INDEX_W + 1)'(mark_index)
        + (mark_last - mark_index >= INDEX_W'(MARK_SPAN) ? (INDEX_W + 1)'(MARK_CLEAR - 1) : '0);
  end

  // Hold every clean clock for two clocks more, until the coarse phase of the clocks after the
  // coarse window is known
  always_ff @(posedge clk) begin
    if (flush || start) begin
      recent_valid <= '{default: 1'b0};
    end else begin
      recent_valid[0] <= clock_kept;
      recent_valid[1] <= recent_valid[0];
    end
    recent[0] <= clock_entry;
    recent[1] <= recent[0];
  end

  // Replay one entry per fit clock, from the first fit clock on
  assign replay_slot = index_next - first_index - INDEX_W'(FIT_DELAY);
  assign replay_read = fitting && !start && index_next >= first_index + INDEX_W'(FIT_DELAY)
      && index_next <= fit_end && replay_slot < INDEX_W'(store_count);

  always_ff @(posedge clk) begin
    if (flush || start) replay_valid <= 1'b0;
    else replay_valid <= replay_read;
    replay_entry <= store[replay_slot[ADDRESS_W-1:0]];
  end

  // Offset of a clock from the coarse phase, taken within half a bit of the zone line
  function automatic point_t point_of(entry_t entry, logic valid);
    point_t point;
    logic signed [20:0] zone;
    logic signed [19:0] offset;
    point.time_from = TIME_W'(entry.index) - TIME_W'(first_index);
    zone = 21'(sector_frequency * ((21'(point.time_from) <<< 1) + CENTRE_OFFSET));
    offset = entry.phase - first_phase + 20'(zone >>> 1);
    point.value = 14'(offset >>> 6);
    point.valid = valid && ENERGY_W'(entry.energy) << (WINDOW_SHIFT + 3)
        >= (coarse_energy << 2) + coarse_energy;
    return point;
  endfunction

  function automatic term_t term_of(point_t point);
    term_t term;
    term.valid = point.valid;
    term.time_from = point.time_from;
    term.value = point.value;
    term.square = SQUARE_W'(SQUARE_W'(point.time_from) * SQUARE_W'(point.time_from));
    term.moment = MOMENT_W'(point.time_from) * MOMENT_W'(point.value);
    return term;
  endfunction

  // Drop the bridge clocks from the first unclean clock after the coarse window on
  always_ff @(posedge clk) begin
    if (flush || start) bridge_clear <= 1'b1;
    else if (coarse_seen && recent[1].index > first_index && !recent_valid[1]) bridge_clear <= 1'b0;
  end

  // Check the clocks that follow a bridge clock, up to MARK_CLEAR - 1 of them
  always_comb begin
    bridge_follow = recent_valid[0];
    if (MARK_CLEAR > 2) bridge_follow &= clock_kept;
    if (MARK_CLEAR > 3) bridge_follow &= clock_live[2] && clock_clean[2];
  end

  // Take a stored entry that ends MARK_CLEAR clocks before the last unclean run, and a recent
  // clock between the coarse window and the first fit clock, each with five eighths of the mean
  // clock energy of the coarse window
  always_ff @(posedge clk) begin
    if (flush || start) begin
      replay_point.valid <= 1'b0;
      bridge_point.valid <= 1'b0;
      replay_term.valid <= 1'b0;
      bridge_term.valid <= 1'b0;
    end else begin
      replay_point <= point_of(replay_entry, replay_valid
          && (INDEX_W + 1)'(replay_entry.index) + (INDEX_W + 1)'(2 * WINDOW + 1)
              <= (INDEX_W + 1)'(first_index)
          && (!mark_found || (INDEX_W + 1)'(replay_entry.index) + (INDEX_W + 1)'(MARK_CLEAR)
              <= mark_limit));
      bridge_point <= point_of(recent[1], recent_valid[1] && coarse_seen
          && recent[1].index > first_index
          && recent[1].index < first_index + INDEX_W'(FIT_DELAY)
          && bridge_clear && bridge_follow);
      replay_term <= term_of(replay_point);
      bridge_term <= term_of(bridge_point);
    end
  end

  // Take the observation of an accepted fit clock, and keep it once its flag is known
  assign fit_data = fitting && !start && index_next <= fit_end
      && index_next >= first_index + INDEX_W'(FIT_DELAY);

  always_ff @(posedge clk) begin
    if (flush || start) begin
      fit_valid <= 1'b0;
      fit_add <= 1'b0;
    end else begin
      fit_valid <= fit_data && stage_d_like;
      fit_add <= fit_valid;
    end
    fit_value <= OBSERVATION_W'((stage_d_nu + NU_W'(stage_d_base)) >>> 6);
    fit_time <= index_next - first_index;
    fit_add_value <= fit_value;
    fit_add_time <= fit_time;
    fit_square <= SQUARE_W'(fit_time) * SQUARE_W'(fit_time);
    fit_moment <= MOMENT_W'(fit_value) * $signed({1'b0, fit_time});
  end

  // Start the sums with the coarse window as C clocks at zero, then add the other clocks
  always_ff @(posedge clk) begin
    logic keep_fit;
    keep_fit = fit_add && !clock_flag;
    if (coarse_found) begin
      sum_count <= COUNT_W'(WINDOW);
      sum_time <= -TIME_SUM_W'(WINDOW * (WINDOW - 1) / 2);
      sum_square <= SQUARE_SUM_W'((WINDOW - 1) * WINDOW * (2 * WINDOW - 1) / 6);
      sum_value <= '0;
      sum_moment <= '0;
    end else begin
      sum_count <= sum_count + COUNT_W'(replay_term.valid) + COUNT_W'(bridge_term.valid)
          + COUNT_W'(keep_fit);
      sum_time <= sum_time
          + (replay_term.valid ? TIME_SUM_W'(replay_term.time_from) : '0)
          + (bridge_term.valid ? TIME_SUM_W'(bridge_term.time_from) : '0)
          + (keep_fit ? TIME_SUM_W'($signed({1'b0, fit_add_time})) : '0);
      sum_square <= sum_square
          + (replay_term.valid ? SQUARE_SUM_W'(replay_term.square) : '0)
          + (bridge_term.valid ? SQUARE_SUM_W'(bridge_term.square) : '0)
          + (keep_fit ? SQUARE_SUM_W'(fit_square) : '0);
      sum_value <= sum_value
          + (replay_term.valid ? VALUE_SUM_W'(replay_term.value) : '0)
          + (bridge_term.valid ? VALUE_SUM_W'(bridge_term.value) : '0)
          + (keep_fit ? VALUE_SUM_W'(fit_add_value) : '0);
      sum_moment <= sum_moment
          + (replay_term.valid ? MOMENT_SUM_W'(replay_term.moment) : '0)
          + (bridge_term.valid ? MOMENT_SUM_W'(bridge_term.moment) : '0)
          + (keep_fit ? MOMENT_SUM_W'(fit_moment) : '0);
    end
  end

  // Solve for the slope once the last flag is known
  assign finish = coarse_seen && !start && index_next == fit_end + INDEX_W'(7);

  always_ff @(posedge clk) begin
    if (flush || start) begin
      stage_valid <= '{default: 1'b0};
    end else begin
      stage_valid[0] <= finish;
      for (int s = 1; s < 6; s++) stage_valid[s] <= stage_valid[s-1];
    end
  end

  // Form the products of the normal equations
  always_ff @(posedge clk) begin
    product_moment <= NUMERATOR_W'($signed({1'b0, sum_count})) * NUMERATOR_W'(sum_moment);
    product_value <= NUMERATOR_W'(sum_time) * NUMERATOR_W'(sum_value);
    product_square <= DENOMINATOR_W'(sum_count)
        * (DENOMINATOR_W'(sum_square) + DENOMINATOR_W'(PRIOR));
    product_time <= DENOMINATOR_W'(sum_time) * DENOMINATOR_W'(sum_time);
  end

  // Take the determinant and the numerator of the slope
  always_ff @(posedge clk) begin
    numerator <= product_moment - product_value;
    denominator <= product_square - product_time;
  end

  // Normalize the determinant to its leading bit and the eight bits below it
  always_ff @(posedge clk) begin
    logic [EXPONENT_W-1:0] top;
    top = '0;
    for (int b = 0; b < DENOMINATOR_W; b++) if (denominator[b]) top = EXPONENT_W'(b);
    exponent <= top;
    mantissa <= 8'(((DENOMINATOR_W + 8)'(denominator) << 8) >> top);
    numerator_pipe[0] <= numerator;
  end

  // Look up the reciprocal, then scale the numerator by it
  always_ff @(posedge clk) begin
    inverse <= FIT_INVERSE[mantissa];
    exponent_pipe[0] <= exponent;
    numerator_pipe[1] <= numerator_pipe[0];
    slope <= SLOPE_W'(numerator_pipe[1]) * $signed({1'b0, inverse});
    exponent_pipe[1] <= exponent_pipe[0];
  end

  // Hand over the zone frequency less the slope, within the load range
  always_ff @(posedge clk) begin
    logic signed [SLOPE_W-1:0] frequency;
    logic signed [SLOPE_W-1:0] handover;
    frequency = slope >>> (6'(exponent_pipe[1]) + 6'd2);
    handover = SLOPE_W'(sector_frequency) - frequency;
    value <= handover > SLOPE_W'(FREQUENCY_RANGE) ? 16'(FREQUENCY_RANGE)
        : handover < -SLOPE_W'(FREQUENCY_RANGE) ? 16'(-FREQUENCY_RANGE) : 16'(handover);
  end

  assign refit_load = stage_valid[5] && !start;
  assign refit_value = value;

endmodule
