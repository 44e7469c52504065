// Equalizer LMS adaptation

module crz_eq_lms
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                           clk,
    input  logic                                           flush,
           crz_cfg_if.unit                                 cfg,
           crz_sample_if.dst                               fe,
           crz_decision_if.dst                             dec,
    input  logic                                           start,
    input  logic                                           load,
    input  logic               [EQ_TAPS-1:0][EQ_TAP_W-1:0] factory_taps,
    output logic               [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps
);

  // Decisions return ALIGN clocks after their samples enter (equalizer and FDTS latency)
  localparam int unsigned ALIGN = 8;
  localparam int unsigned PRECURSORS = EQ_MAIN_TAP;
  localparam int unsigned POSTCURSORS = EQ_TAPS - 1 - EQ_MAIN_TAP;
  localparam int unsigned BACK_CLOCKS = (POSTCURSORS + LANES - 1) / LANES;
  localparam int unsigned DEPTH = ALIGN + BACK_CLOCKS;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned SKIP_CLOCKS = PREAMBLE_BITS / LANES;
  localparam int unsigned PROD_W = EQ_ERROR_W + FE_W;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (LANES + GROUP - 1) / GROUP;
  localparam int unsigned STAGES = 8;
  localparam int unsigned HELD_MIN = 1;
  localparam int unsigned HELD_MAX = EQ_TAPS - 2;
  localparam int unsigned PAIR_AMP_W = EQ_AMP_W + 1;
  localparam int unsigned SQUARE_W = 2 * PAIR_AMP_W;
  localparam int unsigned NORM_W = 19;
  localparam int unsigned LOG_W = 5;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned AMP_PROD_W = EQ_GRAD_W + PAIR_AMP_W;
  localparam int unsigned DOT_W = 34;
  localparam int unsigned PROJ_W = 43;
  localparam int unsigned NEXT_W = EQ_ACC_W + 1;

  typedef logic signed [EQ_ACC_W-1:0] accumulator_t;
  typedef logic signed [EQ_GRAD_W-1:0] gradient_t;
  typedef logic signed [PROJ_W-1:0] projection_t;

  logic [COUNT_W-1:0] count_reg;
  logic [COUNT_W-1:0] count_now;
  logic past_preamble;
  logic [DEPTH-1:0][LANES-1:0][FE_W-1:0] history_sample;
  logic [DEPTH-1:0][LANES-1:0] history_usable;

  logic signed [FE_W-1:0] window_sample[LANES][EQ_TAPS];
  logic [LANES-1:0][EQ_TAPS-1:0] window_usable;

  crz_target_t target;
  logic [3:0] zone_shift;
  logic [EQ_HELD_W-1:0] zone_held;
  logic signed [EQ_TAPS-1:0][EQ_AMP_W-1:0] zone_amp;
  logic [EQ_HELD_W-1:0] held_now;
  logic [1:0] previous_x;
  logic [LANES-1:0] weight;
  logic discard;

  // Error and regressors
  logic signed [EQ_ERROR_W-1:0] error_s1[LANES];
  logic signed [FE_W-1:0] regressor_s1[LANES][EQ_TAPS];
  logic [3:0] shift_s1;
  logic [EQ_HELD_W-1:0] held_s1;
  logic signed [EQ_AMP_W-1:0] amp_s1[EQ_TAPS];

  // Lane products and the amplitude vector of the adapted taps
  logic signed [PROD_W-1:0] product_s2[LANES][EQ_TAPS];
  logic [3:0] shift_s2;
  logic [EQ_HELD_W-1:0] held_s2;
  logic signed [EQ_AMP_W-1:0] free_amp_s2[EQ_TAPS];
  logic signed [PAIR_AMP_W-1:0] pair_amp_s2;

  // Group sums and the norm of the amplitude vector
  gradient_t group_s3[GROUPS][EQ_TAPS];
  logic [3:0] shift_s3;
  logic [EQ_HELD_W-1:0] held_s3;
  logic signed [EQ_AMP_W-1:0] free_amp_s3[EQ_TAPS];
  logic signed [PAIR_AMP_W-1:0] pair_amp_s3;
  logic [NORM_W-1:0] norm_s3;

  // Gradients and the total shift
  gradient_t gradient_s4[EQ_TAPS];
  gradient_t pair_gradient_s4;
  logic [SHIFT_W-1:0] shift_s4;
  logic [EQ_HELD_W-1:0] held_s4;
  logic signed [EQ_AMP_W-1:0] free_amp_s4[EQ_TAPS];
  logic signed [PAIR_AMP_W-1:0] pair_amp_s4;
  logic [NORM_W-1:0] norm_s4;

  // Products with the amplitude vector and with the norm
  logic signed [AMP_PROD_W-1:0] amp_product_s5[EQ_TAPS];
  logic signed [AMP_PROD_W-1:0] pair_amp_product_s5;
  projection_t scaled_s5[EQ_TAPS];
  projection_t pair_scaled_s5;
  logic [SHIFT_W-1:0] shift_s5;
  logic [EQ_HELD_W-1:0] held_s5;
  logic signed [EQ_AMP_W-1:0] free_amp_s5[EQ_TAPS];
  logic signed [PAIR_AMP_W-1:0] pair_amp_s5;

  // Dot product of the amplitude vector and the gradient
  logic signed [DOT_W-1:0] dot_s6;
  projection_t scaled_s6[EQ_TAPS];
  projection_t pair_scaled_s6;
  logic [SHIFT_W-1:0] shift_s6;
  logic [EQ_HELD_W-1:0] held_s6;
  logic signed [EQ_AMP_W-1:0] free_amp_s6[EQ_TAPS];
  logic signed [PAIR_AMP_W-1:0] pair_amp_s6;

  // Component along the amplitude vector
  projection_t along_s7[EQ_TAPS];
  projection_t pair_along_s7;
  projection_t scaled_s7[EQ_TAPS];
  projection_t pair_scaled_s7;
  logic [SHIFT_W-1:0] shift_s7;
  logic [EQ_HELD_W-1:0] held_s7;

  // Steps
  gradient_t step_s8[EQ_TAPS];
  gradient_t pair_step_s8;
  logic [EQ_HELD_W-1:0] held_s8;

  logic [STAGES:1] live;
  gradient_t tap_step[EQ_TAPS];
  logic apply;

  logic [EQ_TAPS-1:0][EQ_ACC_W-1:0] accumulator;

  // Steps of the previous sector or of the gap never reach a new sector
  assign discard = flush || start;

  // Count the clocks of the sector to skip the preamble
  always_comb begin
    if (start) count_now = '0;
    else if (fe.valid && count_reg != '1) count_now = count_reg + 1'b1;
    else count_now = count_reg;
  end

  always_ff @(posedge clk) begin
    if (flush) count_reg <= '0;
    else count_reg <= count_now;
  end

  assign past_preamble = count_now >= COUNT_W'(SKIP_CLOCKS);

  // Keep the samples and their usable bits until the decisions return
  always_ff @(posedge clk) begin
    if (flush) begin
      history_sample <= '0;
      history_usable <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        history_sample[0][i] <= fe.valid ? fe.data[i] : '0;
        history_usable[0][i] <= fe.valid && !fe.erase[i] && past_preamble;
      end
      for (int k = 1; k < DEPTH; k++) begin
        history_sample[k] <= history_sample[k-1];
        history_usable[k] <= history_usable[k-1];
      end
    end
  end

  // Pick each lane's ten-sample window from the history
  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    for (genvar j = 0; j < EQ_TAPS; j++) begin : g_tap
      localparam int Offset = lane + PRECURSORS - j;
      localparam int Clocks = (Offset >= 0) ? Offset / int'(LANES) :
          -((-Offset + int'(LANES) - 1) / int'(LANES));
      localparam int Stage = int'(ALIGN) - 1 - Clocks;
      localparam int Lane = Offset - Clocks * int'(LANES);
      assign window_sample[lane][j] = $signed(history_sample[Stage][Lane]);
      assign window_usable[lane][j] = history_usable[Stage][Lane];
    end
  end

  // Keep the last two decisions for the next clock's first lanes
  always_ff @(posedge clk) begin
    if (flush || !dec.valid) previous_x <= '0;
    else previous_x <= {dec.x[LANES-1], dec.x[LANES-2]};
  end

  assign target = cfg.bank[dec.tag.bank].target;
  assign zone_shift = cfg.bank[dec.tag.bank].eq.lms_shift;
  assign zone_held = cfg.bank[dec.tag.bank].eq.held_tap;
  assign zone_amp = cfg.bank[dec.tag.bank].eq.amp;

  // Clamp the held tap so that both neighbours exist
  always_comb begin
    if (zone_held < EQ_HELD_W'(HELD_MIN)) held_now = EQ_HELD_W'(HELD_MIN);
    else if (zone_held > EQ_HELD_W'(HELD_MAX)) held_now = EQ_HELD_W'(HELD_MAX);
    else held_now = zone_held;
  end

  // Select the lanes whose whole window is usable
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      weight[i] = dec.valid && dec.tag.retry != RETRY_FROZEN && &window_usable[i];
    end
  end

  // Subtract the target terms in a balanced pair of adds
  // A restart clock takes x[0] as both bits before lane 0, because its decisions can jump there
  // from the open-start output to the track level.
  always_ff @(posedge clk) begin
    logic [LANES+1:0] bits;
    bits = {dec.x, dec.restart ? {2{dec.x[0]}} : previous_x};
    for (int i = 0; i < LANES; i++) begin
      logic signed [EQ_ERROR_W-1:0] term[TARGET_TAPS];
      logic signed [EQ_ERROR_W-1:0] equalized;
      for (int n = 0; n < TARGET_TAPS; n++) begin
        logic signed [EQ_ERROR_W-1:0] scaled;
        scaled  = EQ_ERROR_W'($signed(target.g[n])) <<< TARGET_SHIFT;
        term[n] = bits[i+2-n] ? scaled : -scaled;
      end
      equalized = EQ_ERROR_W'($signed(dec.y[i]));
      error_s1[i] <= weight[i] ? (equalized - term[0]) - (term[1] + term[2]) : '0;
    end
  end

  // Take the regressors and the zone values of the decision clock
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      for (int j = 0; j < EQ_TAPS; j++) regressor_s1[i][j] <= window_sample[i][j];
    end
    shift_s1 <= zone_shift;
    held_s1  <= held_now;
    for (int j = 0; j < EQ_TAPS; j++) amp_s1[j] <= zone_amp[j];
  end

  // Multiply every error by its regressors
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      for (int j = 0; j < EQ_TAPS; j++) begin
        product_s2[i][j] <= PROD_W'(error_s1[i]) * PROD_W'(regressor_s1[i][j]);
      end
    end
    shift_s2 <= shift_s1;
    held_s2  <= held_s1;
  end

  // Split the amplitude vector into the free taps and the pair
  always_ff @(posedge clk) begin
    for (int j = 0; j < EQ_TAPS; j++) begin
      if (j + 1 >= int'(held_s1) && j <= int'(held_s1) + 1) free_amp_s2[j] <= '0;
      else free_amp_s2[j] <= amp_s1[j];
    end
    pair_amp_s2 <= PAIR_AMP_W'(amp_s1[held_s1-1]) + PAIR_AMP_W'(amp_s1[held_s1+1]);
  end

  // Sum the lanes in groups of four
  always_ff @(posedge clk) begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      for (int j = 0; j < EQ_TAPS; j++) begin
        gradient_t sum;
        sum = '0;
        for (int i = g * GROUP; i < (g + 1) * GROUP && i < int'(LANES); i++) begin
          sum += EQ_GRAD_W'(product_s2[i][j]);
        end
        group_s3[g][j] <= sum;
      end
    end
    shift_s3 <= shift_s2;
    held_s3  <= held_s2;
  end

  // Square and add the amplitude vector, with a zero norm taken as one
  always_ff @(posedge clk) begin
    logic [NORM_W-1:0] norm;
    norm = NORM_W'(SQUARE_W'(pair_amp_s2) * SQUARE_W'(pair_amp_s2));
    for (int j = 0; j < EQ_TAPS; j++) begin
      norm += NORM_W'(SQUARE_W'(free_amp_s2[j]) * SQUARE_W'(free_amp_s2[j])) << 1;
    end
    norm_s3 <= (norm == '0) ? NORM_W'(1) : norm;
    free_amp_s3 <= free_amp_s2;
    pair_amp_s3 <= pair_amp_s2;
  end

  // Add the groups, and the pair's two taps on their own
  always_ff @(posedge clk) begin
    gradient_t pair_sum;
    pair_sum = '0;
    for (int j = 0; j < EQ_TAPS; j++) begin
      gradient_t total;
      total = '0;
      for (int g = 0; g < int'(GROUPS); g++) total += group_s3[g][j];
      gradient_s4[j] <= total;
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      pair_sum += group_s3[g][held_s3-1] + group_s3[g][held_s3+1];
    end
    pair_gradient_s4 <= pair_sum;
    held_s4 <= held_s3;
    free_amp_s4 <= free_amp_s3;
    pair_amp_s4 <= pair_amp_s3;
    norm_s4 <= norm_s3;
  end

  // Add the step size and the rounded-up log of the norm
  always_ff @(posedge clk) begin
    logic [NORM_W-1:0] below;
    logic [ LOG_W-1:0] log_norm;
    below = norm_s3 - 1'b1;
    log_norm = '0;
    for (int b = 0; b < int'(NORM_W); b++) if (below[b]) log_norm = LOG_W'(b + 1);
    shift_s4 <= SHIFT_W'(shift_s3) + SHIFT_W'(log_norm);
  end

  // Multiply the gradients by the amplitude vector and by the norm
  always_ff @(posedge clk) begin
    for (int j = 0; j < EQ_TAPS; j++) begin
      amp_product_s5[j] <= AMP_PROD_W'(free_amp_s4[j]) * AMP_PROD_W'(gradient_s4[j]);
      scaled_s5[j] <= PROJ_W'(gradient_s4[j]) * $signed({1'b0, norm_s4});
    end
    pair_amp_product_s5 <= AMP_PROD_W'(pair_amp_s4) * AMP_PROD_W'(pair_gradient_s4);
    pair_scaled_s5 <= PROJ_W'(pair_gradient_s4) * $signed({1'b0, norm_s4});
    shift_s5 <= shift_s4;
    held_s5 <= held_s4;
    free_amp_s5 <= free_amp_s4;
    pair_amp_s5 <= pair_amp_s4;
  end

  // Sum the amplitude products, the free taps counted twice
  always_ff @(posedge clk) begin
    logic signed [DOT_W-1:0] dot;
    dot = DOT_W'(pair_amp_product_s5);
    for (int j = 0; j < EQ_TAPS; j++) dot += DOT_W'(amp_product_s5[j]) <<< 1;
    dot_s6 <= dot;
    scaled_s6 <= scaled_s5;
    pair_scaled_s6 <= pair_scaled_s5;
    shift_s6 <= shift_s5;
    held_s6 <= held_s5;
    free_amp_s6 <= free_amp_s5;
    pair_amp_s6 <= pair_amp_s5;
  end

  // Scale the amplitude vector by the dot product
  always_ff @(posedge clk) begin
    for (int j = 0; j < EQ_TAPS; j++) along_s7[j] <= PROJ_W'(free_amp_s6[j]) * PROJ_W'(dot_s6);
    pair_along_s7 <= PROJ_W'(pair_amp_s6) * PROJ_W'(dot_s6);
    scaled_s7 <= scaled_s6;
    pair_scaled_s7 <= pair_scaled_s6;
    shift_s7 <= shift_s6;
    held_s7 <= held_s6;
  end

  // Remove the component along the amplitude vector and scale to a step
  always_ff @(posedge clk) begin
    for (int j = 0; j < EQ_TAPS; j++) begin
      step_s8[j] <= EQ_GRAD_W'((scaled_s7[j] - along_s7[j]) >>> shift_s7);
    end
    pair_step_s8 <= EQ_GRAD_W'((pair_scaled_s7 - pair_along_s7) >>> (shift_s7 + 1'b1));
    held_s8 <= held_s7;
  end

  // Track which steps may still be applied
  always_ff @(posedge clk) begin
    if (discard) live <= '0;
    else live <= {live[STAGES-1:1], 1'b1};
  end

  assign apply = live[STAGES] && cfg.glb.eq_adapt && !start;

  // Hold the main cursor and give its neighbours the pair step
  always_comb begin
    for (int j = 0; j < EQ_TAPS; j++) begin
      if (j == int'(held_s8)) tap_step[j] = '0;
      else if (j + 1 == int'(held_s8) || j == int'(held_s8) + 1) tap_step[j] = pair_step_s8;
      else tap_step[j] = step_s8[j];
    end
  end

  // Load, adapt or hold the accumulators
  always_ff @(posedge clk) begin
    if (flush) begin
      accumulator <= '0;
    end else if (load) begin
      for (int j = 0; j < EQ_TAPS; j++) begin
        accumulator[j] <= {factory_taps[j], EQ_ACC_SHIFT'(0)};
      end
    end else if (apply) begin
      for (int j = 0; j < EQ_TAPS; j++) begin
        logic signed [NEXT_W-1:0] next;
        next = NEXT_W'($signed(accumulator[j])) - NEXT_W'(tap_step[j]);
        if (next > NEXT_W'(2 ** (EQ_ACC_W - 1) - 1))
          accumulator[j] <= accumulator_t'(2 ** (EQ_ACC_W - 1) - 1);
        else if (next < -NEXT_W'(2 ** (EQ_ACC_W - 1)))
          accumulator[j] <= accumulator_t'(-(2 ** (EQ_ACC_W - 1)));
        else accumulator[j] <= accumulator_t'(next);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < EQ_TAPS; j++) taps[j] = accumulator[j][EQ_ACC_W-1-:EQ_TAP_W];
  end

endmodule
