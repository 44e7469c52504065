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
  localparam int unsigned REGRESSORS = EQ_TAPS - 2;
  localparam int unsigned PAIR = EQ_CURSOR_TAP - 1;
  localparam int unsigned REG_W = FE_W + 1;
  localparam int unsigned PROD_W = EQ_ERROR_W + REG_W;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (LANES + GROUP - 1) / GROUP;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned NEXT_W = EQ_ACC_W + 1;

  typedef logic signed [EQ_ACC_W-1:0] accumulator_t;

  logic [COUNT_W-1:0] count_reg;
  logic [COUNT_W-1:0] count_now;
  logic past_preamble;
  logic [DEPTH-1:0][LANES-1:0][FE_W-1:0] history_sample;
  logic [DEPTH-1:0][LANES-1:0] history_usable;

  logic signed [FE_W-1:0] window_sample[LANES][EQ_TAPS];
  logic [LANES-1:0][EQ_TAPS-1:0] window_usable;

  crz_target_t target;
  logic [1:0] previous_x;
  logic [LANES-1:0] weight;
  logic discard;

  logic signed [EQ_ERROR_W-1:0] error_s1[LANES];
  logic signed [REG_W-1:0] regressor_s1[LANES][REGRESSORS];
  logic [3:0] shift_s1;
  logic live_s1;
  logic signed [PROD_W-1:0] product_s2[LANES][REGRESSORS];
  logic [3:0] shift_s2;
  logic live_s2;
  logic signed [EQ_GRAD_W-1:0] group_s3[GROUPS][REGRESSORS];
  logic [3:0] shift_s3;
  logic live_s3;
  logic signed [EQ_GRAD_W-1:0] step_s4[REGRESSORS];
  logic live_s4;
  logic signed [EQ_GRAD_W-1:0] tap_step[EQ_TAPS];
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

  // Form the error of every selected lane
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      weight[i] = dec.valid && dec.tag.retry != RETRY_FROZEN && &window_usable[i];
    end
  end

  // Subtract the target terms in a balanced pair of adds
  always_ff @(posedge clk) begin
    logic [LANES+1:0] bits;
    bits = {dec.x, previous_x[1], previous_x[0]};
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

  // Gather the regressors, with the samples under t3 and t5 added
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      for (int r = 0; r < int'(REGRESSORS); r++) begin
        if (r == int'(PAIR)) begin
          regressor_s1[i][r] <= REG_W'(window_sample[i][PAIR]) +
              REG_W'(window_sample[i][EQ_CURSOR_TAP+1]);
        end else if (r < int'(PAIR)) begin
          regressor_s1[i][r] <= REG_W'(window_sample[i][r]);
        end else begin
          regressor_s1[i][r] <= REG_W'(window_sample[i][r+2]);
        end
      end
    end
    shift_s1 <= cfg.bank[dec.tag.bank].eq.lms_shift;
  end

  // Multiply every error by its regressors
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      for (int r = 0; r < int'(REGRESSORS); r++) begin
        product_s2[i][r] <= PROD_W'(error_s1[i]) * PROD_W'(regressor_s1[i][r]);
      end
    end
    shift_s2 <= shift_s1;
  end

  // Sum the lanes in groups of four
  always_ff @(posedge clk) begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      for (int r = 0; r < int'(REGRESSORS); r++) begin
        logic signed [EQ_GRAD_W-1:0] sum;
        sum = '0;
        for (int i = g * GROUP; i < (g + 1) * GROUP && i < int'(LANES); i++) begin
          sum += EQ_GRAD_W'(product_s2[i][r]);
        end
        group_s3[g][r] <= sum;
      end
    end
    shift_s3 <= shift_s2;
  end

  // Add the groups and scale by the zone step size
  always_ff @(posedge clk) begin
    for (int r = 0; r < int'(REGRESSORS); r++) begin
      logic signed [EQ_GRAD_W-1:0] total;
      logic [SHIFT_W-1:0] amount;
      total = '0;
      for (int g = 0; g < int'(GROUPS); g++) total += group_s3[g][r];
      amount = SHIFT_W'(shift_s3) + ((r == int'(PAIR)) ? SHIFT_W'(1) : SHIFT_W'(0));
      step_s4[r] <= total >>> amount;
    end
  end

  // Track which steps may still be applied
  always_ff @(posedge clk) begin
    if (discard) begin
      live_s1 <= 1'b0;
      live_s2 <= 1'b0;
      live_s3 <= 1'b0;
      live_s4 <= 1'b0;
    end else begin
      live_s1 <= 1'b1;
      live_s2 <= live_s1;
      live_s3 <= live_s2;
      live_s4 <= live_s3;
    end
  end

  assign apply = live_s4 && cfg.glb.eq_adapt && !start;

  // Share the pair step between t3 and t5 and hold the main cursor
  always_comb begin
    for (int j = 0; j < EQ_TAPS; j++) begin
      if (j == int'(PAIR) || j == int'(EQ_CURSOR_TAP) + 1) tap_step[j] = step_s4[PAIR];
      else if (j < int'(PAIR)) tap_step[j] = step_s4[j];
      else if (j > int'(EQ_CURSOR_TAP) + 1) tap_step[j] = step_s4[j-2];
      else tap_step[j] = '0;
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
