// Preamble acquisition estimator

module crz_loop_acq
  import crz_pkg::*;
  import crz_loop_fit_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic                                      clk,
    input logic                                      rst_n,
          crz_cfg_if.unit                            cfg,
          crz_sample_if.dst                          adc,
    input logic               [LANES-1:0][ADC_W-1:0] next_data,
    input logic               [LANES-1:0]            acq_flag,
          crz_decision_if.dst                        dec,
          crz_acq_est_if.src                         est
);

  localparam int unsigned GROUPS = LANES / 4;
  localparam int unsigned GROUP_SHIFT = GROUPS == 2 ? 1 : 0;
  localparam int unsigned WINDOW = 8 / GROUPS;
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW);
  localparam int unsigned TRIM_LEVEL = 93;
  localparam int unsigned LAST_COARSE = LANES == 8 ? 39 : 87;
  localparam int unsigned GAIN_SPAN = LANES == 8 ? 10 : 25;
  localparam int unsigned FIT_SPAN = LANES == 8 ? 40 : 80;
  localparam int unsigned FIT_LATEST = LANES == 8 ? 47 : 95;
  localparam int unsigned FIT_MAX = LANES == 8 ? 40 : 80;
  localparam int unsigned FIT_DELAY = 7;
  localparam int unsigned GAIN_DELAY = 10;
  localparam int unsigned ENERGY_MIN = 24;
  localparam int unsigned CLOCK_ENERGY_MIN = 3 * GROUPS;
  localparam int unsigned GAIN_WINDOWS_MAX = 32;
  localparam int unsigned DD_WAIT = 12;
  localparam int unsigned DD_HOLD = 100;
  localparam int signed FREQUENCY_RANGE = 1536 * LANES;
  localparam int signed NU_LIMIT = 2 ** 18;
  localparam int unsigned HALF_CODE = 2 ** 12;

  localparam int unsigned INDEX_W = 8;
  localparam int unsigned INDEX_MAX = 2 ** INDEX_W - 1;
  localparam int unsigned DIFF_W = ADC_W + 2;
  localparam int unsigned CLOCK_W = DIFF_W + 2;
  localparam logic signed [ADC_W-1:0] ADC_MAX = ADC_W'(2 ** (ADC_W - 1) - 1);
  localparam logic signed [ADC_W-1:0] ADC_MIN = ADC_W'(-(2 ** (ADC_W - 1)));
  localparam int signed RAIL_EXTRA = 6;
  localparam int unsigned SUM_W = 12;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned ANGLE_W = 13;
  localparam int unsigned FLAG_DEPTH = WINDOW - 1;
  localparam int unsigned U_W = 26;
  localparam int unsigned F_W = 16;
  localparam int unsigned U_DEPTH = WINDOW + 5;
  localparam int unsigned U_SUM_W = U_W + 3;
  localparam int unsigned G_DEPTH = WINDOW + 5;
  localparam int unsigned LOG_W = 13;
  localparam int unsigned NORM_W = 20;
  localparam int unsigned VECTOR_W = 25;
  localparam int unsigned TRIG_W = 18;
  localparam int unsigned REF_W = 28;
  localparam int unsigned NU_W = 38;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned Q_W = 32;
  localparam int unsigned SY_W = 40;
  localparam int unsigned SK_W = 48;
  localparam int unsigned WIDE_W = 64;
  localparam int unsigned GAIN_SUM_W = 21;

  typedef enum logic [1:0] {
    ACQ_IDLE,
    ACQ_SEARCH,
    ACQ_FIT,
    ACQ_DONE
  } acq_state_e;

  typedef struct packed {
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [ANGLE_W-1:0]         z;
  } cordic_t;

  typedef struct packed {
    logic       zero;
    logic [3:0] exponent;
    logic [5:0] mantissa;
  } log_split_t;

  localparam logic [ANGLE_W-1:0] ATAN[8] = '{
      13'd1024,
      13'd605,
      13'd319,
      13'd162,
      13'd81,
      13'd41,
      13'd20,
      13'd10
  };

  // 1600 log10(2) e and 1600 log10(1 + m/64), rounded half up
  localparam logic [LOG_W-1:0] EXPONENT_LOG[12] = '{
      13'd0,
      13'd482,
      13'd963,
      13'd1445,
      13'd1927,
      13'd2408,
      13'd2890,
      13'd3372,
      13'd3853,
      13'd4335,
      13'd4816,
      13'd5298
  };
  localparam logic [8:0] MANTISSA_LOG[64] = '{
      9'd0,
      9'd11,
      9'd21,
      9'd32,
      9'd42,
      9'd52,
      9'd62,
      9'd72,
      9'd82,
      9'd91,
      9'd101,
      9'd110,
      9'd119,
      9'd128,
      9'd137,
      9'd146,
      9'd155,
      9'd164,
      9'd172,
      9'd181,
      9'd189,
      9'd197,
      9'd205,
      9'd213,
      9'd221,
      9'd229,
      9'd237,
      9'd245,
      9'd252,
      9'd260,
      9'd267,
      9'd274,
      9'd282,
      9'd289,
      9'd296,
      9'd303,
      9'd310,
      9'd317,
      9'd324,
      9'd331,
      9'd337,
      9'd344,
      9'd351,
      9'd357,
      9'd364,
      9'd370,
      9'd376,
      9'd383,
      9'd389,
      9'd395,
      9'd401,
      9'd407,
      9'd413,
      9'd419,
      9'd425,
      9'd431,
      9'd437,
      9'd443,
      9'd448,
      9'd454,
      9'd460,
      9'd465,
      9'd471,
      9'd476
  };

  logic flush;
  logic start;

  logic signed [CLOCK_W-1:0] next_i;
  logic signed [CLOCK_W-1:0] next_q;
  logic [CLOCK_W-1:0] next_e;
  logic [CLOCK_W-1:0] next_r;
  logic [CLOCK_W-1:0] next_group_e[GROUPS];
  logic signed [CLOCK_W-1:0] next_lead_i;
  logic signed [CLOCK_W-1:0] next_lead_q;
  logic signed [CLOCK_W-1:0] now_lead_i;
  logic signed [CLOCK_W-1:0] now_lead_q;
  logic signed [CLOCK_W-1:0] clock_lead_i;
  logic signed [CLOCK_W-1:0] clock_lead_q;
  logic signed [CLOCK_W-1:0] hist_lead_i[WINDOW];
  logic signed [CLOCK_W-1:0] hist_lead_q[WINDOW];
  logic signed [CLOCK_W-1:0] now_i;
  logic signed [CLOCK_W-1:0] now_q;
  logic [CLOCK_W-1:0] now_e;
  logic [CLOCK_W-1:0] now_r;
  logic [CLOCK_W-1:0] now_group_e[GROUPS];

  logic signed [CLOCK_W-1:0] clock_i;
  logic signed [CLOCK_W-1:0] clock_q;
  logic [CLOCK_W-1:0] clock_e;
  logic [CLOCK_W-1:0] clock_r;
  logic [CLOCK_W-1:0] clock_group_e[GROUPS];
  logic signed [CLOCK_W-1:0] hist_i[WINDOW];
  logic signed [CLOCK_W-1:0] hist_q[WINDOW];
  logic [CLOCK_W-1:0] hist_e[WINDOW];
  logic [CLOCK_W-1:0] hist_r[WINDOW];
  logic [CLOCK_W-1:0] hist_group_e[WINDOW][GROUPS];
  logic signed [SUM_W-1:0] window_i;
  logic signed [SUM_W-1:0] window_q;
  logic signed [SUM_W-1:0] window_ni;
  logic signed [SUM_W-1:0] window_nq;
  logic [SUM_W-1:0] window_e;
  logic [SUM_W-1:0] window_r;
  logic window_like;
  logic signed [SUM_W-1:0] trim_i;
  logic signed [SUM_W-1:0] trim_q;
  logic signed [SUM_W-1:0] trim_ni;
  logic signed [SUM_W-1:0] trim_nq;

  cordic_t cordic[4];
  cordic_t trim_cordic[4];

  logic [INDEX_W-1:0] index_reg;
  logic [INDEX_W-1:0] index_now;
  logic [1:0] epoch;
  logic [1:0] epoch_now;
  logic seen;
  logic [INDEX_W-1:0] index_pipe[2];
  logic [1:0] epoch_pipe[2];
  logic seen_pipe[2];
  logic valid_pipe[2];
  logic erase_pipe[2];
  logic clock_flag;
  logic flag_hist[FLAG_DEPTH];
  logic window_balanced;
  logic window_flagged;

  logic signed [U_W-1:0] applied_hist[U_DEPTH];
  logic signed [U_SUM_W-1:0] applied_sum;
  logic [GAIN_CODE_W-1:0] gain_hist[G_DEPTH];
  logic gain_steady;

  logic verdict_current;
  logic verdict_accept;
  logic [INDEX_W-1:0] verdict_index;

  acq_state_e state;
  logic coarse_found;
  logic give_up;
  logic coarse_pipe[5];
  logic [INDEX_W-1:0] first_index;
  logic [INDEX_W-1:0] fit_end;
  logic [INDEX_W:0] fit_end_now;
  logic signed [SUM_W-1:0] first_i;
  logic signed [SUM_W-1:0] first_q;
  logic signed [U_W-1:0] first_mean;
  logic [GAIN_CODE_W-1:0] first_gain;
  logic signed [F_W-1:0] zone_frequency;
  logic signed [F_W-1:0] sector_frequency;

  logic [NORM_W-1:0] norm;
  logic [4:0] norm_exponent;
  logic [21:0] norm_scale;
  logic signed [VECTOR_W-1:0] scaled_i;
  logic signed [VECTOR_W-1:0] scaled_q;
  logic signed [19:0] first_phase;

  logic signed [PHASE_W-1:0] estimate;
  logic signed [PHASE_W-1:0] estimate_prev;
  logic signed [PHASE_W-1:0] frequency_fit;

  logic signed [PHASE_W-1:0] stage_a_base;
  logic signed [Q_W-1:0] stage_a_guess;
  logic [9:0] stage_a_angle;
  logic signed [7:0] stage_a_gain;
  logic signed [TRIG_W-1:0] stage_b_cos;
  logic signed [TRIG_W-1:0] stage_b_sin;
  logic signed [PHASE_W-1:0] stage_b_base;
  logic signed [Q_W-1:0] stage_b_guess;
  logic signed [REF_W-1:0] stage_c_cos;
  logic signed [REF_W-1:0] stage_c_sin;
  logic signed [PHASE_W-1:0] stage_c_base;
  logic signed [Q_W-1:0] stage_c_guess;
  logic signed [NU_W-1:0] stage_d_nu;
  logic stage_d_like;
  logic signed [PHASE_W-1:0] stage_d_base;
  logic signed [Q_W-1:0] stage_d_guess;

  logic fit_data;
  logic [INDEX_W-1:0] fit_time;
  logic [6:0] fit_count;
  logic signed [Q_W-1:0] observation;
  logic signed [Q_W-1:0] cancel_q[2];
  logic [INDEX_W-1:0] cancel_time[2];
  logic cancel_fit[2];
  logic signed [SY_W-1:0] sum_y;
  logic signed [SK_W-1:0] sum_k;
  logic signed [SK_W-1:0] cancel_k;
  logic [INDEX_W-1:0] fit_time_ahead;
  logic [6:0] fit_limit_ahead;
  logic signed [27:0] phase_y;
  logic signed [27:0] phase_k;
  logic signed [27:0] frequency_y;
  logic signed [27:0] frequency_k;
  logic signed [WIDE_W-1:0] phase_weight;
  logic signed [WIDE_W-1:0] frequency_weight;
  logic signed [PHASE_W-1:0] landing_prior;
  logic signed [PHASE_W-1:0] landing_prior_start;
  logic fit_clock;
  logic freq_clock;

  logic gain_window_pipe[6];
  logic gain_late_pipe[6];
  logic [GAIN_CODE_W-1:0] gain_code_pipe[6];
  log_split_t log_part;
  logic [LOG_W-1:0] level;
  log_split_t trim_part;
  logic [LOG_W-1:0] trim_level;
  logic gain_coarse_pipe[6];
  logic signed [GAIN_SUM_W-1:0] gain_sum;
  logic [5:0] gain_count;
  logic gain_pending;
  logic gain_late_used;
  logic give_up_seen;
  logic gain_late_pipe_load[2];
  logic [GAIN_CODE_W-1:0] gain_late_value[2];
  logic [INDEX_W-1:0] gain_index;
  logic default_gain_load;

  logic [INDEX_W-1:0] end_index;
  logic end_known;
  logic [INDEX_W-1:0] dec_index_reg;
  logic [INDEX_W-1:0] dec_index;
  logic dec_start;
  logic [2:0] start_balance;
  logic sector_bank;
  logic sector_frozen;

  assign flush = !rst_n || cfg.chan_rst;
  assign start = adc.valid && adc.tag.start;

  // Sum the quadrature pairs of the next clock's groups
  always_comb begin
    next_i = '0;
    next_q = '0;
    next_e = '0;
    next_r = '0;
    next_lead_i = '0;
    next_lead_q = '0;
    for (int g = 0; g < GROUPS; g++) begin
      logic signed [DIFF_W-1:0] w[4];
      logic signed [DIFF_W-1:0] diff02;
      logic signed [DIFF_W-1:0] diff31;
      for (int n = 0; n < 4; n++) w[n] = extended(next_data[4*g+n]);
      diff02 = w[0] - w[2];
      diff31 = w[3] - w[1];
      next_group_e[g] = magnitude_of(diff02) + magnitude_of(diff31);
      if (g == 0) begin
        next_lead_i = CLOCK_W'(diff02);
        next_lead_q = CLOCK_W'(diff31);
      end
      next_i += CLOCK_W'(diff02);
      next_q += CLOCK_W'(diff31);
      next_e += next_group_e[g];
      next_r += magnitude_of(w[0] + w[2]) + magnitude_of(w[1] + w[3]);
    end
  end

  function automatic logic [CLOCK_W-1:0] magnitude_of(logic signed [DIFF_W-1:0] value);
    return value[DIFF_W-1] ? CLOCK_W'(-value) : CLOCK_W'(value);
  endfunction

  // Move a rail sample past the rail by the mean overshoot of a preamble read 12 dB high,
  // because a window that clips would read its level low.
  function automatic logic signed [DIFF_W-1:0] extended(logic signed [ADC_W-1:0] sample);
    if (sample == ADC_MAX) return DIFF_W'(ADC_MAX) + DIFF_W'(RAIL_EXTRA);
    if (sample == ADC_MIN) return DIFF_W'(ADC_MIN) - DIFF_W'(RAIL_EXTRA);
    return DIFF_W'(sample);
  endfunction

  always_ff @(posedge clk) begin
    now_i   <= next_i;
    now_q   <= next_q;
    now_e   <= next_e;
    now_r   <= next_r;
    clock_i <= now_i;
    clock_q <= now_q;
    clock_e <= now_e;
    clock_r <= now_r;
    now_group_e <= next_group_e;
    clock_group_e <= now_group_e;
    now_lead_i <= next_lead_i;
    now_lead_q <= next_lead_q;
    clock_lead_i <= now_lead_i;
    clock_lead_q <= now_lead_q;
  end

  // Slide the window sums over the last WINDOW clocks
  always_ff @(posedge clk) begin
    if (flush) begin
      for (int n = 0; n < WINDOW; n++) begin
        hist_i[n] <= '0;
        hist_q[n] <= '0;
        hist_e[n] <= '0;
        hist_r[n] <= '0;
        hist_group_e[n] <= '{default: '0};
        hist_lead_i[n] <= '0;
        hist_lead_q[n] <= '0;
      end
      window_i  <= '0;
      window_q  <= '0;
      window_ni <= '0;
      window_nq <= '0;
      window_e  <= '0;
      window_r  <= '0;
      trim_i    <= '0;
      trim_q    <= '0;
      trim_ni   <= '0;
      trim_nq   <= '0;
    end else begin
      hist_i[0] <= clock_i;
      hist_q[0] <= clock_q;
      hist_e[0] <= clock_e;
      hist_r[0] <= clock_r;
      hist_group_e[0] <= clock_group_e;
      hist_lead_i[0] <= clock_lead_i;
      hist_lead_q[0] <= clock_lead_q;
      for (int n = 1; n < WINDOW; n++) begin
        hist_i[n] <= hist_i[n-1];
        hist_q[n] <= hist_q[n-1];
        hist_e[n] <= hist_e[n-1];
        hist_r[n] <= hist_r[n-1];
        hist_group_e[n] <= hist_group_e[n-1];
        hist_lead_i[n] <= hist_lead_i[n-1];
        hist_lead_q[n] <= hist_lead_q[n-1];
      end
      window_i  <= window_i + SUM_W'(clock_i) - SUM_W'(hist_i[WINDOW-1]);
      window_q  <= window_q + SUM_W'(clock_q) - SUM_W'(hist_q[WINDOW-1]);
      window_ni <= window_ni - SUM_W'(clock_i) + SUM_W'(hist_i[WINDOW-1]);
      window_nq <= window_nq - SUM_W'(clock_q) + SUM_W'(hist_q[WINDOW-1]);
      window_e  <= window_e + SUM_W'(clock_e) - SUM_W'(hist_e[WINDOW-1]);
      window_r  <= window_r + SUM_W'(clock_r) - SUM_W'(hist_r[WINDOW-1]);

      // Leave the first group of the new window out of the trimmed sums
      trim_i    <= window_i + SUM_W'(clock_i) - SUM_W'(hist_i[WINDOW-1])
          - SUM_W'(hist_lead_i[WINDOW-2]);
      trim_q    <= window_q + SUM_W'(clock_q) - SUM_W'(hist_q[WINDOW-1])
          - SUM_W'(hist_lead_q[WINDOW-2]);
      trim_ni   <= window_ni - SUM_W'(clock_i) + SUM_W'(hist_i[WINDOW-1])
          + SUM_W'(hist_lead_i[WINDOW-2]);
      trim_nq   <= window_nq - SUM_W'(clock_q) + SUM_W'(hist_q[WINDOW-1])
          + SUM_W'(hist_lead_q[WINDOW-2]);
    end
  end

  assign window_like = (window_e >= window_r + (window_r << 1))
      && (window_e >= SUM_W'(ENERGY_MIN));

  // Rotate into the right half plane, then run two CORDIC iterations per stage
  function automatic cordic_t rotate(cordic_t value, int unsigned i);
    cordic_t next;
    if (!value.y[CORDIC_W-1]) begin
      next.x = value.x + (value.y >>> i);
      next.y = value.y - (value.x >>> i);
      next.z = value.z + ATAN[i];
    end else begin
      next.x = value.x - (value.y >>> i);
      next.y = value.y + (value.x >>> i);
      next.z = value.z - ATAN[i];
    end
    return next;
  endfunction

  // Start from the sums or their negation, whichever lies in the right half plane
  function automatic cordic_t cordic_start(logic signed [SUM_W-1:0] i, logic signed [SUM_W-1:0] q,
                                           logic signed [SUM_W-1:0] ni,
                                           logic signed [SUM_W-1:0] nq);
    cordic_t value;
    if (!i[SUM_W-1]) begin
      value.x = CORDIC_W'(i) <<< 3;
      value.y = CORDIC_W'(q) <<< 3;
      value.z = '0;
    end else begin
      value.x = CORDIC_W'(ni) <<< 3;
      value.y = CORDIC_W'(nq) <<< 3;
      value.z = ANGLE_W'(4096);
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    cordic[0] <= rotate(rotate(cordic_start(window_i, window_q, window_ni, window_nq), 0), 1);
    for (int s = 1; s < 4; s++) cordic[s] <= rotate(rotate(cordic[s-1], 2 * s), 2 * s + 1);
  end

  // Run the trimmed sums through a second CORDIC, whose angle goes unused
  always_ff @(posedge clk) begin
    trim_cordic[0] <= rotate(rotate(cordic_start(trim_i, trim_q, trim_ni, trim_nq), 0), 1);
    for (int s = 1; s < 4; s++)
      trim_cordic[s] <= rotate(rotate(trim_cordic[s-1], 2 * s), 2 * s + 1);
  end

  // Count clocks from the last sector start; the epoch tells sectors apart in the pipeline
  assign index_now = start ? '0 : (index_reg == INDEX_W'(INDEX_MAX) ? index_reg : index_reg + 1'b1);
  assign epoch_now = start ? epoch + 1'b1 : epoch;

  always_ff @(posedge clk) begin
    if (flush) begin
      index_reg <= '0;
      epoch <= '0;
      seen <= 1'b0;
    end else begin
      index_reg <= index_now;
      epoch <= epoch_now;
      seen <= seen || start;
    end
  end

  // Bring the index, valid and erase bits to the clock in which the raw hits arrive
  always_ff @(posedge clk) begin
    if (flush) begin
      seen_pipe[0] <= 1'b0;
      seen_pipe[1] <= 1'b0;
    end else begin
      seen_pipe[0] <= seen || start;
      seen_pipe[1] <= seen_pipe[0];
    end
    index_pipe[0] <= index_now;
    epoch_pipe[0] <= epoch_now;
    valid_pipe[0] <= adc.valid;
    erase_pipe[0] <= |adc.erase;
    index_pipe[1] <= index_pipe[0];
    epoch_pipe[1] <= epoch_pipe[0];
    valid_pipe[1] <= valid_pipe[0];
    erase_pipe[1] <= erase_pipe[0];
  end

  assign clock_flag = (|acq_flag) || !valid_pipe[1] || erase_pipe[1];

  always_ff @(posedge clk) begin
    flag_hist[0] <= clock_flag;
    for (int n = 1; n < FLAG_DEPTH; n++) flag_hist[n] <= flag_hist[n-1];
  end

  always_comb begin
    window_flagged = clock_flag;
    for (int n = 0; n < FLAG_DEPTH; n++) window_flagged |= flag_hist[n];
  end

  // Keep the applied phase and gain code of the clocks that a window covers
  always_ff @(posedge clk) begin
    applied_hist[0] <= $signed({est.applied_code, 13'b0});
    for (int n = 1; n < U_DEPTH; n++) applied_hist[n] <= applied_hist[n-1];
    gain_hist[0] <= est.gain_now;
    for (int n = 1; n < G_DEPTH; n++) gain_hist[n] <= gain_hist[n-1];
  end

  always_comb begin
    applied_sum = '0;
    for (int n = 5; n < WINDOW + 5; n++) applied_sum += U_SUM_W'(applied_hist[n]);
  end

  always_comb begin
    gain_steady = 1'b1;
    for (int n = 6; n < WINDOW + 5; n++) gain_steady &= gain_hist[n] == gain_hist[5];
  end

  // Every clock of the coarse window, and every group of its first clock, holds at least five
  // eighths of the mean. A weak group later in the window is noise, not erased track, so it is
  // let through to avoid a late coarse window.
  always_comb begin
    window_balanced = 1'b1;
    for (int n = 0; n < WINDOW; n++)
      window_balanced &= (SUM_W + 3)'(hist_e[n]) << (WINDOW_SHIFT + 3)
          >= (SUM_W + 3)'(window_e) + ((SUM_W + 3)'(window_e) << 2);
    for (int g = 0; g < GROUPS; g++)
      window_balanced &= (SUM_W + 3)'(hist_group_e[WINDOW-1][g]) << (WINDOW_SHIFT + GROUP_SHIFT + 3)
          >= (SUM_W + 3)'(window_e) + ((SUM_W + 3)'(window_e) << 2);
  end

  // Judge the window that ended two clocks ago, on its own flags
  assign verdict_current = seen_pipe[1] && epoch_pipe[1] == epoch_now && !start;
  assign verdict_index = index_pipe[1];
  assign verdict_accept = verdict_current && verdict_index >= INDEX_W'(WINDOW - 1)
      && !window_flagged && window_like;

  assign coarse_found = state == ACQ_SEARCH && verdict_accept && window_balanced && gain_steady
      && verdict_index <= INDEX_W'(LAST_COARSE);
  assign give_up = state == ACQ_SEARCH && verdict_current && !coarse_found
      && verdict_index >= INDEX_W'(LAST_COARSE);

  assign fit_end_now = (INDEX_W + 1)'(verdict_index) + (INDEX_W + 1)'(FIT_SPAN) > (INDEX_W + 1)'(FIT_LATEST)
      ? (INDEX_W + 1)'(FIT_LATEST) : (INDEX_W + 1)'(verdict_index) + (INDEX_W + 1)'(FIT_SPAN);

  assign zone_frequency = clamp_frequency(cfg.bank[adc.tag.bank].timing.freq_default);

  function automatic logic signed [F_W-1:0] clamp_frequency(logic signed [FREQ_W-1:0] value);
    if (value > FREQ_W'(2 ** 15 - 1)) return F_W'(2 ** 15 - 1);
    if (value < -FREQ_W'(2 ** 15)) return F_W'(-(2 ** 15));
    return F_W'(value);
  endfunction

  // Step through the sector: search for the coarse window, run the fit, then hand over
  always_ff @(posedge clk) begin
    if (flush) begin
      state <= ACQ_IDLE;
      end_known <= 1'b0;
      end_index <= '0;
      first_index <= '0;
      sector_frequency <= '0;
    end else if (start) begin
      state <= adc.tag.retry == RETRY_FROZEN ? ACQ_IDLE : ACQ_SEARCH;
      end_known <= 1'b0;
      sector_frequency <= zone_frequency;
    end else begin
      case (state)
        ACQ_SEARCH: begin
          if (coarse_found) begin
            state <= ACQ_FIT;
            first_index <= verdict_index;
            fit_end <= fit_end_now[INDEX_W-1:0];
            end_index <= fit_end_now[INDEX_W-1:0] + 1'b1;
            end_known <= 1'b1;
          end else if (give_up) begin
            state <= ACQ_DONE;
            end_index <= INDEX_W'(LAST_COARSE + 3);
            end_known <= 1'b1;
          end
        end
        ACQ_FIT: begin
          if (index_now >= fit_end + 1'b1) state <= ACQ_DONE;
        end
        default: ;
      endcase
    end
  end

  // Keep the coarse window's sums, applied phase and gain code
  always_ff @(posedge clk) begin
    if (coarse_found) begin
      first_i <= window_i;
      first_q <= window_q;
      first_mean <= U_W'(applied_sum >>> WINDOW_SHIFT);
      first_gain <= gain_hist[5];
    end
  end

  always_ff @(posedge clk) begin
    if (flush || start) begin
      for (int n = 0; n < 5; n++) coarse_pipe[n] <= 1'b0;
    end else begin
      coarse_pipe[0] <= coarse_found;
      for (int n = 1; n < 5; n++) coarse_pipe[n] <= coarse_pipe[n-1];
    end
  end

  // Scale the coarse vector to phase units through the normalized squared length
  always_ff @(posedge clk) begin
    norm <= NORM_W'(32'(window_i) * 32'(window_i) + 32'(window_q) * 32'(window_q));
  end

  always_ff @(posedge clk) begin
    if (coarse_pipe[0]) begin
      logic [4:0] top;
      logic [NORM_W+5:0] shifted;
      top = '0;
      for (int b = 0; b < NORM_W; b++) if (norm[b]) top = 5'(b);
      shifted = (NORM_W + 6)'(norm) << 6;
      norm_exponent <= top;
      norm_scale <= FIT_SCALE[6'(shifted >> top)];
    end
  end

  always_ff @(posedge clk) begin
    if (coarse_pipe[1]) begin
      logic signed [WIDE_W-1:0] product_i;
      logic signed [WIDE_W-1:0] product_q;
      int shift;
      product_i = WIDE_W'(first_i) * $signed({1'b0, norm_scale});
      product_q = WIDE_W'(first_q) * $signed({1'b0, norm_scale});
      shift = int'(norm_exponent) + int'(GROUP_SHIFT) - 2;
      if (shift >= 0) begin
        scaled_i <= VECTOR_W'(product_i >>> shift);
        scaled_q <= VECTOR_W'(product_q >>> shift);
      end else begin
        scaled_i <= VECTOR_W'(product_i <<< -shift);
        scaled_q <= VECTOR_W'(product_q <<< -shift);
      end
    end
  end

  // Take the coarse phase of the channel from the CORDIC angle and the applied phase
  always_ff @(posedge clk) begin
    if (coarse_pipe[3]) begin
      logic signed [19:0] tau;
      tau = $signed({~cordic[3].z[10], cordic[3].z[9:0], 9'b0});
      first_phase <= 20'(tau - 20'(first_mean));
    end
  end

  // Reference stage A: expected offset of the clock four clocks ahead
  always_ff @(posedge clk) begin
    logic [INDEX_W:0] time_ahead;
    logic signed [PHASE_W-1:0] prior;
    logic signed [21:0] expected;
    logic signed [9:0] gain_step;
    time_ahead = (INDEX_W + 1)'(index_now) + 4 - (INDEX_W + 1)'(first_index);
    prior = prior_phase(sector_frequency, time_ahead);
    expected = 22'($signed({est.applied_code, 13'b0}) - first_mean) + 22'(estimate_prev - prior);
    gain_step = 10'(est.gain_now) - 10'(first_gain);
    stage_a_angle <= expected[21:12];
    stage_a_gain <= gain_step > 10'sd127 ? 8'sd127 : gain_step < -10'sd128 ? -8'sd128 : 8'(gain_step);
    stage_a_base <= estimate_prev - PHASE_W'({1'b0, expected[11:0]});
    stage_a_guess <= Q_W'(estimate_prev >>> 6);
  end

  function automatic logic signed [PHASE_W-1:0] prior_phase(logic signed [F_W-1:0] frequency,
                                                             logic [INDEX_W:0] clocks);
    logic signed [PHASE_W-1:0] span;
    span = PHASE_W'(2 * int'(clocks) + int'(WINDOW) - 1);
    return (PHASE_W'(frequency) * span) >>> 1;
  endfunction

  // Reference stage B: cosine and sine of the expected angle, scaled by the gain change
  function automatic logic signed [TRIG_W-1:0] sine_of(logic [9:0] angle);
    logic [8:0] offset;
    logic signed [TRIG_W-1:0] value;
    offset = angle[8] ? 9'd256 - 9'(angle[7:0]) : 9'(angle[7:0]);
    value  = TRIG_W'(FIT_QUARTER[offset]);
    return angle[9] ? -value : value;
  endfunction

  always_ff @(posedge clk) begin
    logic signed [TRIG_W-1:0] sine;
    logic signed [TRIG_W-1:0] cosine;
    logic signed [TRIG_W+16:0] ratio;
    sine = sine_of(stage_a_angle);
    cosine = sine_of(stage_a_angle + 10'd256);
    ratio = (TRIG_W + 17)'($signed({1'b0, FIT_GAIN_RATIO[8'(stage_a_gain)+8'd128]}));
    stage_b_cos <= TRIG_W'(((TRIG_W + 17)'(cosine) * ratio) >>> 14);
    stage_b_sin <= TRIG_W'(((TRIG_W + 17)'(sine) * ratio) >>> 14);
    stage_b_base <= stage_a_base;
    stage_b_guess <= stage_a_guess;
  end

  // Reference stage C: turn the scaled coarse vector
  always_ff @(posedge clk) begin
    logic signed [WIDE_W-1:0] real_part;
    logic signed [WIDE_W-1:0] imaginary_part;
    real_part = WIDE_W'(scaled_i) * WIDE_W'(stage_b_cos) - WIDE_W'(scaled_q) * WIDE_W'(stage_b_sin);
    imaginary_part = WIDE_W'(scaled_i) * WIDE_W'(stage_b_sin)
        + WIDE_W'(scaled_q) * WIDE_W'(stage_b_cos);
    stage_c_cos <= REF_W'(real_part >>> 14);
    stage_c_sin <= REF_W'(imaginary_part >>> 14);
    stage_c_base <= stage_b_base;
    stage_c_guess <= stage_b_guess;
  end

  // Stage D: offset of the next clock's samples from the reference
  always_ff @(posedge clk) begin
    stage_d_nu <= NU_W'(next_q) * NU_W'(stage_c_cos) - NU_W'(next_i) * NU_W'(stage_c_sin);
    stage_d_like <= (next_e >= next_r + (next_r << 1)) && (next_e >= CLOCK_W'(CLOCK_ENERGY_MIN));
    stage_d_base <= stage_c_base;
    stage_d_guess <= stage_c_guess;
  end

  // Stage E: observation of this clock, running sums and the fit
  assign fit_time = index_now - first_index;
  assign fit_data = state == ACQ_FIT && !start && index_now <= fit_end
      && index_now >= first_index + INDEX_W'(FIT_DELAY);
  assign fit_count = 7'(fit_time - INDEX_W'(FIT_DELAY - 1));

  always_comb begin
    logic signed [Q_W-1:0] measured;
    logic rejected;
    measured = Q_W'((WIDE_W'(stage_d_nu) + WIDE_W'(stage_d_base)) >>> 6);
    rejected = !stage_d_like || stage_d_nu >= NU_W'(NU_LIMIT) || stage_d_nu <= -NU_W'(NU_LIMIT);
    observation = rejected ? stage_d_guess : measured;
  end

  always_ff @(posedge clk) begin
    if (flush || start) begin
      cancel_fit[0] <= 1'b0;
      cancel_fit[1] <= 1'b0;
    end else begin
      cancel_fit[0] <= fit_data;
      cancel_fit[1] <= cancel_fit[0];
    end
    cancel_q[0] <= stage_d_guess - observation;
    cancel_time[0] <= fit_time;
    cancel_q[1] <= cancel_q[0];
    cancel_time[1] <= cancel_time[0];
    cancel_k <= SK_W'(cancel_q[0]) * SK_W'($signed({1'b0, cancel_time[0]}));
  end

  // Look up the next clock's fit coefficients
  assign fit_time_ahead = (index_now == INDEX_W'(INDEX_MAX) ? index_now : index_now + 1'b1)
      - first_index;
  assign fit_limit_ahead = fit_limit_of(7'(fit_time_ahead - INDEX_W'(FIT_DELAY - 1)));

  // The weights fold the observation's two products into one, so stage E multiplies the
  // observation once. They hold only in a fit clock, which never follows a start or a coarse find.
  always_ff @(posedge clk) begin
    phase_y <= fit_a(fit_limit_ahead);
    phase_k <= fit_b(fit_limit_ahead);
    frequency_y <= fit_cf(fit_limit_ahead);
    frequency_k <= fit_df(fit_limit_ahead);
    phase_weight <= WIDE_W'(fit_a(fit_limit_ahead))
        + WIDE_W'(fit_b(fit_limit_ahead)) * WIDE_W'($signed({1'b0, fit_time_ahead}));
    frequency_weight <= WIDE_W'(fit_cf(fit_limit_ahead))
        + WIDE_W'(fit_df(fit_limit_ahead)) * WIDE_W'($signed({1'b0, fit_time_ahead}));
  end

  function automatic logic [6:0] fit_limit_of(logic [6:0] count);
    return count > 7'(FIT_MAX) ? 7'(FIT_MAX) : count;
  endfunction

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
        logic signed [  SY_W-1:0] base_y;
        logic signed [  SK_W-1:0] base_k;
        logic signed [WIDE_W-1:0] phase_sum;
        logic signed [WIDE_W-1:0] frequency_sum;
        base_y = sum_y;
        base_k = sum_k;
        if (cancel_fit[1] && clock_flag) begin
          base_y += SY_W'(cancel_q[1]);
          base_k += cancel_k;
        end

        // Split the sums around the observation, which is exact because neither sum can wrap
        phase_sum = WIDE_W'(phase_y) * WIDE_W'(base_y) + WIDE_W'(phase_k) * WIDE_W'(base_k)
            + WIDE_W'(observation) * phase_weight;
        frequency_sum = WIDE_W'(frequency_y) * WIDE_W'(base_y)
            + WIDE_W'(frequency_k) * WIDE_W'(base_k) + WIDE_W'(observation) * frequency_weight;
        sum_y <= base_y + SY_W'(observation);
        sum_k <= base_k + SK_W'(observation) * SK_W'($signed({1'b0, fit_time}));
        estimate <= PHASE_W'(phase_sum >>> 18);
        frequency_fit <= PHASE_W'(frequency_sum >>> 18);
      end
    end
  end

  function automatic logic signed [27:0] fit_a(logic [6:0] count);
    return LANES == 8 ? FIT8_A[count[5:0]] : FIT4_A[count];
  endfunction
  function automatic logic signed [27:0] fit_b(logic [6:0] count);
    return LANES == 8 ? FIT8_B[count[5:0]] : FIT4_B[count];
  endfunction
  function automatic logic signed [27:0] fit_cf(logic [6:0] count);
    return LANES == 8 ? FIT8_CF[count[5:0]] : FIT4_CF[count];
  endfunction
  function automatic logic signed [27:0] fit_df(logic [6:0] count);
    return LANES == 8 ? FIT8_DF[count[5:0]] : FIT4_DF[count];
  endfunction

  // Phase target for the timing loop and the frequency handed over at the end of the fit
  assign fit_clock = state == ACQ_FIT && !start && index_now >= first_index + INDEX_W'(FIT_DELAY)
      && index_now <= fit_end + 1'b1;
  assign freq_clock = fit_clock && index_now == fit_end + 1'b1;

  // Compute the next clock's landing prior
  always_ff @(posedge clk) begin
    logic signed [F_W-1:0] frequency_ahead;
    logic [INDEX_W-1:0] first_ahead;
    logic [INDEX_W-1:0] index_ahead;
    frequency_ahead = flush ? '0 : start ? zone_frequency : sector_frequency;
    first_ahead = flush ? '0 : !start && coarse_found ? verdict_index : first_index;
    index_ahead = flush ? INDEX_W'(1) : index_now == INDEX_W'(INDEX_MAX) ? index_now
        : index_now + 1'b1;
    landing_prior <= prior_phase(
        frequency_ahead, (INDEX_W + 1)'(index_ahead) + 5 - (INDEX_W + 1)'(first_ahead)
    );
    landing_prior_start <= prior_phase(
        frequency_ahead, (INDEX_W + 1)'(5) - (INDEX_W + 1)'(first_ahead)
    );
  end

  // Take the landing prior from the look-ahead, which covers a start in the next clock too
  always_comb begin
    logic signed [19:0] target;
    logic signed [PHASE_W-1:0] handover;
    target = 20'(HALF_CODE) - first_phase - 20'(estimate)
        + 20'(start ? landing_prior_start : landing_prior);
    handover = PHASE_W'(sector_frequency) - frequency_fit;
    est.fit_target = target;
    est.freq_value = handover > PHASE_W'(FREQUENCY_RANGE) ? 16'(FREQUENCY_RANGE)
        : handover < -PHASE_W'(FREQUENCY_RANGE) ? 16'(-FREQUENCY_RANGE) : 16'(handover);
  end

  assign est.fit = fit_clock;
  assign est.freq_load = freq_clock;

  // Gain: read every early window against the code applied to it
  always_ff @(posedge clk) begin
    logic qualifies;
    logic [INDEX_W:0] first_now;
    logic [INDEX_W:0] load_clock;
    first_now = (INDEX_W + 1)'(coarse_found ? verdict_index : first_index);
    load_clock = first_now + (INDEX_W + 1)'(GAIN_SPAN);
    qualifies = verdict_accept && gain_steady && (coarse_found || state == ACQ_FIT)
        && (INDEX_W + 1)'(verdict_index) >= first_now;
    if (flush || start) begin
      for (int n = 0; n < 6; n++) begin
        gain_window_pipe[n] <= 1'b0;
        gain_late_pipe[n] <= 1'b0;
        gain_coarse_pipe[n] <= 1'b0;
      end
    end else begin
      gain_coarse_pipe[0] <= coarse_found;
      gain_window_pipe[0] <= qualifies
          && (INDEX_W + 1)'(verdict_index) + (INDEX_W + 1)'(GAIN_DELAY) <= load_clock;
      gain_late_pipe[0] <= qualifies
          && (INDEX_W + 1)'(verdict_index) + (INDEX_W + 1)'(GAIN_DELAY) > load_clock
          && (INDEX_W + 1)'(verdict_index) <= (coarse_found ? fit_end_now : (INDEX_W + 1)'(fit_end));
      for (int n = 1; n < 6; n++) begin
        gain_window_pipe[n] <= gain_window_pipe[n-1];
        gain_late_pipe[n] <= gain_late_pipe[n-1];
        gain_coarse_pipe[n] <= gain_coarse_pipe[n-1];
      end
    end
    gain_code_pipe[0] <= gain_hist[5];
    for (int n = 1; n < 6; n++) gain_code_pipe[n] <= gain_code_pipe[n-1];
    if (coarse_found) gain_index <= load_clock[INDEX_W-1:0];
  end

  // Split a CORDIC magnitude into exponent and mantissa, then look both up
  function automatic log_split_t log_split(logic signed [CORDIC_W-1:0] x);
    logic [10:0] magnitude;
    log_split_t split;
    magnitude = 11'(x >>> 3);
    split.exponent = '0;
    for (int b = 0; b < 11; b++) if (magnitude[b]) split.exponent = 4'(b);
    split.zero = magnitude == '0;
    split.mantissa = 6'((magnitude << (4'd10 - split.exponent)) >> 4);
    return split;
  endfunction

  function automatic logic [LOG_W-1:0] log_level(log_split_t split);
    return split.zero ? '0 : EXPONENT_LOG[split.exponent] + LOG_W'(MANTISSA_LOG[split.mantissa]);
  endfunction

  // Take each window's magnitude, and the trimmed coarse magnitude, to the log domain
  always_ff @(posedge clk) begin
    log_part <= log_split(cordic[3].x);
    level <= log_level(log_part);
    trim_part <= log_split(trim_cordic[3].x);
    trim_level <= log_level(trim_part);
  end

  // Average the gain values and load once, or load a late window alone
  always_ff @(posedge clk) begin
    logic signed [GAIN_SUM_W-1:0] value;
    logic [LOG_W:0] window_level;

    // Read the coarse window without its first group, which follows erased track and reads high
    window_level = gain_coarse_pipe[5] ? (LOG_W + 1)'(trim_level) + (LOG_W + 1)'(TRIM_LEVEL)
        : (LOG_W + 1)'(level);
    value = (GAIN_SUM_W'(gain_code_pipe[5]) <<< 3)
        + GAIN_SUM_W'(cfg.bank[sector_bank].gain.acq_level) - GAIN_SUM_W'(window_level);
    if (flush || start) begin
      gain_sum <= '0;
      gain_count <= '0;
      gain_pending <= 1'b0;
      gain_late_used <= 1'b0;
      gain_late_pipe_load[0] <= 1'b0;
      gain_late_pipe_load[1] <= 1'b0;
    end else begin
      if (coarse_found) gain_pending <= 1'b1;
      if (gain_pending && index_now == gain_index) gain_pending <= 1'b0;
      if (gain_window_pipe[5] && gain_count < 6'(GAIN_WINDOWS_MAX)) begin
        gain_sum <= gain_sum + value;
        gain_count <= gain_count + 1'b1;
      end
      gain_late_pipe_load[0] <= 1'b0;
      if (gain_late_pipe[5] && gain_count == '0 && !gain_late_used) begin
        gain_late_used <= 1'b1;
        gain_late_pipe_load[0] <= 1'b1;
        gain_late_value[0] <= gain_code_of((GAIN_SUM_W + 17)'(value));
      end
      gain_late_pipe_load[1] <= gain_late_pipe_load[0];
      gain_late_value[1] <= gain_late_value[0];
    end
  end

  function automatic logic [GAIN_CODE_W-1:0] gain_code_of(logic signed [GAIN_SUM_W+16:0] total);
    logic signed [GAIN_SUM_W+16:0] code;
    code = (total + 4) >>> 3;
    return code < 0 ? '0 : code > 255 ? 8'd255 : 8'(code);
  endfunction

  always_ff @(posedge clk) begin
    if (flush || start) give_up_seen <= 1'b0;
    else give_up_seen <= give_up;
  end

  assign default_gain_load = give_up_seen;

  always_comb begin
    logic signed [GAIN_SUM_W+16:0] average;
    average = (GAIN_SUM_W + 17)'(gain_sum) * (GAIN_SUM_W + 17)'($signed({1'b0, FIT_RECIPROCAL[gain_count]}));
    est.gain_load = 1'b0;
    est.gain_value = cfg.bank[sector_bank].gain.gain_default;
    if (!start) begin
      if (gain_pending && index_now == gain_index && gain_count != '0) begin
        est.gain_load  = 1'b1;
        est.gain_value = gain_code_of(average >>> 15);
      end else if (gain_late_pipe_load[1]) begin
        est.gain_load  = 1'b1;
        est.gain_value = gain_late_value[1];
      end else if (default_gain_load) begin
        est.gain_load = 1'b1;
      end
    end
  end

  // Index the decision stream and keep the sectors of both sides in step
  assign dec_start = dec.valid && dec.tag.start;
  assign dec_index = dec_start ? '0
      : (dec_index_reg == INDEX_W'(INDEX_MAX) ? dec_index_reg : dec_index_reg + 1'b1);

  always_ff @(posedge clk) begin
    if (flush) begin
      dec_index_reg <= INDEX_W'(INDEX_MAX);
      start_balance <= '0;
      sector_bank   <= 1'b0;
      sector_frozen <= 1'b0;
    end else begin
      dec_index_reg <= dec_index;
      start_balance <= start_balance + 3'(start) - 3'(dec_start);
      if (start) begin
        sector_bank   <= adc.tag.bank;
        sector_frozen <= adc.tag.retry == RETRY_FROZEN;
      end
    end
  end

  assign est.start = start;
  assign est.start_bank = adc.tag.bank;
  assign est.start_frozen = start && adc.tag.retry == RETRY_FROZEN;
  assign est.sector_frozen = sector_frozen;
  assign est.same_sector = start_balance == '0;
  assign est.dd_ready = end_known && index_reg >= end_index
      && {1'b0, dec_index} >= {1'b0, end_index} + (INDEX_W + 1)'(DD_WAIT);
  assign est.dd_settled = est.dd_ready
      && {1'b0, dec_index} >= {1'b0, end_index} + (INDEX_W + 1)'(DD_WAIT + DD_HOLD);

endmodule
