// Acquisition estimator window sums and CORDIC

module crz_loop_acq_window
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     chan_rst,
    input  logic        [      LANES-1:0][ADC_W-1:0] next_data,
    input  logic        [      LANES-1:0]            acq_flag,
    input  logic                                     adc_valid,
    input  logic                                     adc_erase,
    input  logic        [  APPLIED_W-1:0]            applied_code,
    input  logic        [GAIN_CODE_W-1:0]            gain_now,
    output logic signed [      SUM_W-1:0]            window_i,
    output logic signed [      SUM_W-1:0]            window_q,
    output logic                                     window_like,
    output logic                                     window_shaped,
    output logic                                     window_nearly_shaped,
    output logic signed [                3:0]        window_turn,
    output logic                                     window_flagged,
    output logic                                     window_balanced,
    output logic                                     window_clocks_like,
    output logic                                     window_lead_like,
    output logic                                     gain_steady,
    output logic                                     clock_flag,
    output logic signed [        U_W-1:0]            window_mean,
    output logic        [GAIN_CODE_W-1:0]            window_gain,
    output logic        [    ANGLE_W-3:0]            window_angle,
    output logic signed [   CORDIC_W-1:0]            window_x,
    output logic signed [   CORDIC_W-1:0]            trim_x,
    output logic                                     window_rail
);

  localparam int unsigned GROUPS = LANES / 4;
  localparam int unsigned GROUP_SHIFT = GROUPS == 2 ? 1 : 0;
  localparam int unsigned WINDOW = 8 / GROUPS;
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW);
  localparam int unsigned ENERGY_MIN = 24;
  localparam int unsigned FLAG_DEPTH = WINDOW - 1;
  localparam int unsigned U_DEPTH = WINDOW + 5;
  localparam int unsigned U_SUM_W = U_W + 3;
  localparam int unsigned G_DEPTH = WINDOW + 5;
  localparam int TURN_LIMIT = LANES == 8 ? 4 : 0;
  localparam int unsigned RATIO_W = SUM_W + 7;

  // 128 tan(45 - 90 (k - 0.5) / 8 degrees): the ratio below which a turn of k eighths is taken
  localparam int unsigned TURN_BOUND[4] = '{105, 68, 39, 13};

  logic flush;
  logic signed [CLOCK_W-1:0] next_i;
  logic signed [CLOCK_W-1:0] next_q;
  logic [CLOCK_W-1:0] next_e;
  logic [CLOCK_W-1:0] next_r;
  logic [CLOCK_W-1:0] next_group_e[GROUPS];
  logic [1:0] next_unshaped;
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
  logic [1:0] now_unshaped;
  logic next_rail;
  logic now_rail;
  logic clock_rail;
  logic hist_rail[WINDOW];
  logic rail_pipe[4];

  logic signed [CLOCK_W-1:0] clock_i;
  logic signed [CLOCK_W-1:0] clock_q;
  logic [CLOCK_W-1:0] clock_e;
  logic [CLOCK_W-1:0] clock_r;
  logic [CLOCK_W-1:0] clock_group_e[GROUPS];
  logic [1:0] clock_unshaped;
  logic signed [CLOCK_W-1:0] hist_i[WINDOW];
  logic signed [CLOCK_W-1:0] hist_q[WINDOW];
  logic [CLOCK_W-1:0] hist_e[WINDOW];
  logic [CLOCK_W-1:0] hist_r[WINDOW];
  logic [CLOCK_W-1:0] hist_group_e[WINDOW][GROUPS];
  logic hist_like[WINDOW];
  logic [1:0] hist_unshaped[WINDOW];
  logic lead_like;
  logic signed [SUM_W-1:0] window_ni;
  logic signed [SUM_W-1:0] window_nq;
  logic [SUM_W-1:0] window_e;
  logic [SUM_W-1:0] window_r;
  logic signed [SUM_W-1:0] trim_i;
  logic signed [SUM_W-1:0] trim_q;
  logic signed [SUM_W-1:0] trim_ni;
  logic signed [SUM_W-1:0] trim_nq;
  logic signed [SUM_W-1:0] next_window_i;
  logic signed [SUM_W-1:0] next_window_q;
  logic signed [SUM_W-1:0] next_window_ni;
  logic signed [SUM_W-1:0] next_window_nq;
  logic [SUM_W+2:0] window_spread;

  cordic_t cordic[4];
  cordic_t trim_cordic[4];

  logic valid_pipe[2];
  logic erase_pipe[2];
  logic flag_hist[FLAG_DEPTH];

  logic signed [U_W-1:0] applied_hist[U_DEPTH];
  logic signed [U_SUM_W-1:0] applied_sum;
  logic [GAIN_CODE_W-1:0] gain_hist[G_DEPTH];

  assign flush = !rst_n || chan_rst;

  // Sum the quadrature pairs of the next clock's groups
  always_comb begin
    next_i = '0;
    next_q = '0;
    next_e = '0;
    next_r = '0;
    next_lead_i = '0;
    next_lead_q = '0;
    next_unshaped = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_sum_t sum;
      sum = group_sum(next_data[4*g+:4]);
      next_group_e[g] = sum.e;
      next_unshaped += 2'(!sum.shaped);
      if (g == 0) begin
        next_lead_i = CLOCK_W'(sum.i);
        next_lead_q = CLOCK_W'(sum.q);
      end
      next_i += CLOCK_W'(sum.i);
      next_q += CLOCK_W'(sum.q);
      next_e += sum.e;
      next_r += sum.r;
    end
    next_rail = 1'b0;
    for (int n = 0; n < LANES; n++)
    next_rail |= $signed(next_data[n]) == ADC_MAX || $signed(next_data[n]) == ADC_MIN;
  end

  always_ff @(posedge clk) begin
    now_i <= next_i;
    now_q <= next_q;
    now_e <= next_e;
    now_r <= next_r;
    clock_i <= now_i;
    clock_q <= now_q;
    clock_e <= now_e;
    clock_r <= now_r;
    now_group_e <= next_group_e;
    clock_group_e <= now_group_e;
    now_unshaped <= next_unshaped;
    clock_unshaped <= now_unshaped;
    now_lead_i <= next_lead_i;
    now_lead_q <= next_lead_q;
    clock_lead_i <= now_lead_i;
    clock_lead_q <= now_lead_q;
    now_rail <= next_rail;
    clock_rail <= now_rail;
  end

  assign next_window_i  = window_i + SUM_W'(clock_i) - SUM_W'(hist_i[WINDOW-1]);
  assign next_window_q  = window_q + SUM_W'(clock_q) - SUM_W'(hist_q[WINDOW-1]);
  assign next_window_ni = window_ni - SUM_W'(clock_i) + SUM_W'(hist_i[WINDOW-1]);
  assign next_window_nq = window_nq - SUM_W'(clock_q) + SUM_W'(hist_q[WINDOW-1]);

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
        hist_rail[n] <= 1'b0;
        hist_like[n] <= 1'b0;
        hist_unshaped[n] <= '0;
      end
      lead_like <= 1'b0;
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
      window_spread <= '0;
    end else begin
      hist_i[0] <= clock_i;
      hist_q[0] <= clock_q;
      hist_e[0] <= clock_e;
      hist_r[0] <= clock_r;
      hist_group_e[0] <= clock_group_e;
      hist_lead_i[0] <= clock_lead_i;
      hist_lead_q[0] <= clock_lead_q;
      hist_rail[0] <= clock_rail;
      hist_like[0] <= clock_like(clock_e, clock_r, GROUPS) && clock_unshaped == '0;
      hist_unshaped[0] <= clock_unshaped;
      lead_like <= hist_like[WINDOW-1];
      for (int n = 1; n < WINDOW; n++) begin
        hist_i[n] <= hist_i[n-1];
        hist_q[n] <= hist_q[n-1];
        hist_e[n] <= hist_e[n-1];
        hist_r[n] <= hist_r[n-1];
        hist_group_e[n] <= hist_group_e[n-1];
        hist_lead_i[n] <= hist_lead_i[n-1];
        hist_lead_q[n] <= hist_lead_q[n-1];
        hist_rail[n] <= hist_rail[n-1];
        hist_like[n] <= hist_like[n-1];
        hist_unshaped[n] <= hist_unshaped[n-1];
      end
      window_i  <= next_window_i;
      window_q  <= next_window_q;
      window_ni <= next_window_ni;
      window_nq <= next_window_nq;
      // Add the magnitudes of the new sums, taken from the sums or their negations. Their total
      // never exceeds the window energy of at most 8 groups of 132 (below 2^11), so the spread
      // times 8 fits in SUM_W + 3 bits.
      window_spread <= (SUM_W + 3)'(next_window_i[SUM_W-1] ? next_window_ni : next_window_i)
          + (SUM_W + 3)'(next_window_q[SUM_W-1] ? next_window_nq : next_window_q);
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

  // Count the groups that lose the 2T shape. A coarse window may hold one of them between its
  // end clocks, where erased track, a defect or a sync mark would show, so that a group weakened
  // by noise does not hold the coarse window back by a whole window length.
  always_comb begin
    logic [3:0] inner;
    logic ends;
    inner = '0;
    for (int n = 1; n < WINDOW - 1; n++) inner += 4'(hist_unshaped[n]);
    ends = hist_unshaped[0] == '0 && hist_unshaped[WINDOW-1] == '0;
    window_shaped = ends && inner == '0;
    window_nearly_shaped = ends && inner <= 4'd1;
  end

  // Test the pattern, and the signs of the groups against seven eighths of the energy
  assign window_like = (window_e >= window_r + (window_r << 1)) && (window_e >= SUM_W'(ENERGY_MIN))
      && (window_spread << 3) >= ((SUM_W + 3)'(window_e) << 3) - (SUM_W + 3)'(window_e);

  // Turn toward the nearer bit centre in eighths of a bit, from the ratio of the sums
  always_comb begin
    logic [RATIO_W-1:0] size_i;
    logic [RATIO_W-1:0] size_q;
    logic [2:0] eighths;
    logic past;
    size_i = RATIO_W'(window_i[SUM_W-1] ? window_ni : window_i);
    size_q = RATIO_W'(window_q[SUM_W-1] ? window_nq : window_q);
    eighths = '0;
    for (int k = 0; k < TURN_LIMIT; k++)
    if ((size_i << 7) <= size_q * RATIO_W'(TURN_BOUND[k])
        || (size_q << 7) <= size_i * RATIO_W'(TURN_BOUND[k]))
      eighths += 1'b1;

    // A folded angle past 45 degrees puts the window past the bit centre
    past = (window_i[SUM_W-1] ? window_q <= 0 : window_q >= 0) ? size_q > size_i : size_q < size_i;
    window_turn = past ? -$signed({1'b0, eighths}) : $signed({1'b0, eighths});
  end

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

  assign window_angle = cordic[3].z[ANGLE_W-3:0];
  assign window_x = cordic[3].x;
  assign trim_x = trim_cordic[3].x;

  // Mark a window with a rail sample, in step with the CORDIC
  always_ff @(posedge clk) begin
    logic railed;
    railed = 1'b0;
    for (int n = 0; n < WINDOW; n++) railed |= hist_rail[n];
    rail_pipe[0] <= railed;
    for (int s = 1; s < 4; s++) rail_pipe[s] <= rail_pipe[s-1];
  end

  assign window_rail = rail_pipe[3];

  // Bring the valid and erase bits to the clock in which the raw hits arrive
  always_ff @(posedge clk) begin
    if (flush) begin
      valid_pipe <= '{default: 1'b0};
      erase_pipe <= '{default: 1'b0};
    end else begin
      valid_pipe[0] <= adc_valid;
      erase_pipe[0] <= adc_erase;
      valid_pipe[1] <= valid_pipe[0];
      erase_pipe[1] <= erase_pipe[0];
    end
  end

  assign clock_flag = (|acq_flag) || !valid_pipe[1] || erase_pipe[1];

  always_ff @(posedge clk) begin
    if (flush) begin
      flag_hist <= '{default: 1'b0};
    end else begin
      flag_hist[0] <= clock_flag;
      for (int n = 1; n < FLAG_DEPTH; n++) flag_hist[n] <= flag_hist[n-1];
    end
  end

  always_comb begin
    window_flagged = clock_flag;
    for (int n = 0; n < FLAG_DEPTH; n++) window_flagged |= flag_hist[n];
  end

  // Keep the applied phase and gain code of the clocks that a window covers
  always_ff @(posedge clk) begin
    applied_hist[0] <= $signed({applied_code, 13'b0});
    for (int n = 1; n < U_DEPTH; n++) applied_hist[n] <= applied_hist[n-1];
    gain_hist[0] <= gain_now;
    for (int n = 1; n < G_DEPTH; n++) gain_hist[n] <= gain_hist[n-1];
  end

  always_comb begin
    applied_sum = '0;
    for (int n = 5; n < WINDOW + 5; n++) applied_sum += U_SUM_W'(applied_hist[n]);
  end

  assign window_mean = U_W'(applied_sum >>> WINDOW_SHIFT);
  assign window_gain = gain_hist[5];

  always_comb begin
    gain_steady = 1'b1;
    for (int n = 6; n < WINDOW + 5; n++) gain_steady &= gain_hist[n] == gain_hist[5];
  end

  // Every clock of the window, and every group of its first clock, holds at least five eighths
  // of the mean. A weak group later in the window is noise, not erased track, so it is let
  // through to avoid a late coarse window.
  always_comb begin
    window_balanced = 1'b1;
    for (int n = 0; n < WINDOW; n++)
    window_balanced &= (SUM_W + 3)'(hist_e[n]) << (WINDOW_SHIFT + 3)
          >= (SUM_W + 3)'(window_e) + ((SUM_W + 3)'(window_e) << 2);
    for (int g = 0; g < GROUPS; g++)
    window_balanced &= (SUM_W + 3)'(hist_group_e[WINDOW-1][g]) << (WINDOW_SHIFT + GROUP_SHIFT + 3)
          >= (SUM_W + 3)'(window_e) + ((SUM_W + 3)'(window_e) << 2);
  end

  // Pass the end clocks of the window, and the clock before it, through the preamble test of
  // their own, taken once as each clock enters. A sync mark or a defect is at least as long as a
  // window, so it reaches an end clock of every window that it enters. The clock before can still
  // carry the tail of a sync mark that pulls the angle.
  assign window_lead_like = lead_like;
  assign window_clocks_like = hist_like[0] && hist_like[WINDOW-1];

`ifndef SYNTHESIS
  // Check the bound that keeps the sign test from wrapping
  assert property (@(posedge clk) disable iff (flush) window_spread <= (SUM_W + 3)'(window_e));
`endif

endmodule
