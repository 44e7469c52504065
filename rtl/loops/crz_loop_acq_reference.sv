// Acquisition estimator fit reference

module crz_loop_acq_reference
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
    input  logic                                     coarse_found,
    input  logic        [      LANES-1:0][ADC_W-1:0] next_data,
    input  logic        [    INDEX_W-1:0]            index_last,
    input  logic        [    INDEX_W-1:0]            first_index,
    input  logic signed [        F_W-1:0]            sector_frequency,
    input  logic        [  APPLIED_W-1:0]            applied_code,
    input  logic        [GAIN_CODE_W-1:0]            gain_now,
    input  logic signed [      SUM_W-1:0]            window_i,
    input  logic signed [      SUM_W-1:0]            window_q,
    input  logic signed [        U_W-1:0]            window_mean,
    input  logic        [GAIN_CODE_W-1:0]            window_gain,
    input  logic        [    ANGLE_W-3:0]            window_angle,
    input  logic signed [    PHASE_W-1:0]            estimate_prev,
    output logic signed [           19:0]            first_phase,
    output logic signed [       NU_W-1:0]            stage_d_nu,
    output logic                                     stage_d_like,
    output logic signed [    PHASE_W-1:0]            stage_d_base,
    output logic signed [        Q_W-1:0]            stage_d_guess
);

  localparam int unsigned GROUPS = LANES / 4;
  localparam int unsigned GROUP_SHIFT = GROUPS == 2 ? 1 : 0;
  localparam int unsigned WINDOW = 8 / GROUPS;
  localparam int unsigned NORM_W = 20;
  localparam int unsigned VECTOR_W = 25;
  localparam int unsigned TRIG_W = 18;
  localparam int unsigned REF_W = 28;
  localparam int unsigned SCALE_W = SUM_W + 23;
  localparam int unsigned TURN_W = REF_W + 14;

  logic flush;
  logic signed [CLOCK_W-1:0] next_i;
  logic signed [CLOCK_W-1:0] next_q;
  logic [CLOCK_W-1:0] next_e;
  logic [CLOCK_W-1:0] next_r;
  logic next_shaped;
  logic signed [CLOCK_W+1:0] next_toward;

  logic coarse_pipe[5];
  logic signed [SUM_W-1:0] first_i;
  logic signed [SUM_W-1:0] first_q;
  logic signed [U_W-1:0] first_mean;
  logic [GAIN_CODE_W-1:0] first_gain;

  logic [NORM_W-1:0] norm;
  logic [4:0] norm_exponent;
  logic [21:0] norm_scale;
  logic signed [VECTOR_W-1:0] scaled_i;
  logic signed [VECTOR_W-1:0] scaled_q;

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

  assign flush = !rst_n || chan_rst;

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

  // Keep the coarse window's sums, applied phase and gain code
  always_ff @(posedge clk) begin
    if (coarse_found) begin
      first_i <= window_i;
      first_q <= window_q;
      first_mean <= window_mean;
      first_gain <= window_gain;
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
      norm_scale <= FIT_SCALE[6'(shifted>>top)];
    end
  end

  always_ff @(posedge clk) begin
    if (coarse_pipe[1]) begin
      logic signed [SCALE_W-1:0] product_i;
      logic signed [SCALE_W-1:0] product_q;
      int shift;
      product_i = SCALE_W'(first_i) * $signed({1'b0, norm_scale});
      product_q = SCALE_W'(first_q) * $signed({1'b0, norm_scale});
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
      tau = $signed({~window_angle[10], window_angle[9:0], 9'b0});
      first_phase <= 20'(tau - 20'(first_mean));
    end
  end

  // Reference stage A: expected offset of the clock four clocks ahead. The clocks are counted
  // from the index register, because the clock of a start is never read by a fit clock.
  always_ff @(posedge clk) begin
    logic [INDEX_W-1:0] index_next;
    logic [INDEX_W:0] time_ahead;
    logic signed [PHASE_W-1:0] prior;
    logic signed [21:0] expected;
    logic signed [9:0] gain_step;
    index_next = index_last == INDEX_W'(INDEX_MAX) ? index_last : index_last + 1'b1;
    time_ahead = (INDEX_W + 1)'(index_next) + 4 - (INDEX_W + 1)'(first_index);
    prior = prior_phase(sector_frequency, time_ahead, WINDOW);
    expected = 22'($signed({applied_code, 13'b0}) - first_mean) + 22'(estimate_prev - prior);
    gain_step = 10'(gain_now) - 10'(first_gain);
    stage_a_angle <= expected[21:12];
    stage_a_gain <= gain_step > 10'sd127 ? 8'sd127 : gain_step < -10'sd128 ? -8'sd128 : 8'(gain_step);
    stage_a_base <= estimate_prev - PHASE_W'({1'b0, expected[11:0]});
    stage_a_guess <= Q_W'(estimate_prev >>> 6);
  end

  // Reference stage B: cosine and sine of the expected angle, scaled by the gain change
  function automatic logic signed [TRIG_W-1:0] sine_of(logic [9:0] angle);
    logic [8:0] offset;
    logic signed [TRIG_W-1:0] value;
    offset = angle[8] ? 9'd256 - 9'(angle[7:0]) : 9'(angle[7:0]);
    value  = TRIG_W'(FIT_QUARTER[offset]);
    return angle[9] ? -value : value;
  endfunction

  always_ff @(posedge clk) begin
    logic signed [ TRIG_W-1:0] sine;
    logic signed [ TRIG_W-1:0] cosine;
    logic signed [TRIG_W+16:0] ratio;
    sine   = sine_of(stage_a_angle);
    cosine = sine_of(stage_a_angle + 10'd256);
    ratio  = (TRIG_W + 17)'($signed({1'b0, FIT_GAIN_RATIO[8'(stage_a_gain)+8'd128]}));
    stage_b_cos   <= TRIG_W'(((TRIG_W + 17)'(cosine) * ratio) >>> 14);
    stage_b_sin   <= TRIG_W'(((TRIG_W + 17)'(sine) * ratio) >>> 14);
    stage_b_base  <= stage_a_base;
    stage_b_guess <= stage_a_guess;
  end

  // Reference stage C: turn the scaled coarse vector
  always_ff @(posedge clk) begin
    logic signed [TURN_W-1:0] real_part;
    logic signed [TURN_W-1:0] imaginary_part;
    real_part = TURN_W'(scaled_i) * TURN_W'(stage_b_cos) - TURN_W'(scaled_q) * TURN_W'(stage_b_sin);
    imaginary_part = TURN_W'(scaled_i) * TURN_W'(stage_b_sin)
        + TURN_W'(scaled_q) * TURN_W'(stage_b_cos);
    stage_c_cos   <= REF_W'(real_part >>> 14);
    stage_c_sin   <= REF_W'(imaginary_part >>> 14);
    stage_c_base  <= stage_b_base;
    stage_c_guess <= stage_b_guess;
  end

  // Project the next clock's sums on the quadrant of the reference
  assign next_toward = (stage_c_cos[REF_W-1] ? -(CLOCK_W + 2)'(next_i) : (CLOCK_W + 2)'(next_i))
      + (stage_c_sin[REF_W-1] ? -(CLOCK_W + 2)'(next_q) : (CLOCK_W + 2)'(next_q));

  // Stage D: offset of the next clock's samples from the reference. The offset limit is tested
  // here and not in the fit, which has no slack for it.
  always_ff @(posedge clk) begin
    logic signed [NU_W-1:0] nu;
    nu = NU_W'(next_q) * NU_W'(stage_c_cos) - NU_W'(next_i) * NU_W'(stage_c_sin);
    stage_d_nu <= nu;
    stage_d_like <= clock_like(next_e, next_r, GROUPS) && next_shaped && next_toward > 0
        && nu < NU_W'(NU_LIMIT) && nu > -NU_W'(NU_LIMIT);
    stage_d_base <= stage_c_base;
    stage_d_guess <= stage_c_guess;
  end

endmodule
