// Decision-directed timing and gain errors

module crz_loop_error
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic               clk,
    input logic               rst_n,
          crz_cfg_if.unit     cfg,
          crz_decision_if.dst dec,
          crz_acq_if.dst      acq,
          crz_acq_est_if.dst  est,
          crz_loop_err_if.src err
);

  localparam int unsigned LEVEL_W = 6;
  localparam int unsigned PRODUCT_W = EQ_W + LEVEL_W;
  localparam int unsigned SQUARE_W = 2 * LEVEL_W;
  localparam int unsigned LANE_T_W = PRODUCT_W + 1;
  localparam int unsigned LANE_G_W = PRODUCT_W + 2;
  localparam int unsigned PAIRS = LANES / 2;
  localparam int unsigned STAGES = 4;
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned SPAN = 16;
  localparam int unsigned WINDOW_W = $clog2(SPAN * LANES + 1);
  localparam int unsigned SUM_W = TIMING_ERROR_W - 1;
  localparam int unsigned TRIPLE_W = SUM_W + 2;
  localparam int signed ERROR_MAX = 2 ** (TIMING_ERROR_W - 1) - 1;
  localparam int signed ERROR_MIN = -(2 ** (TIMING_ERROR_W - 1));

  crz_target_t target;

  logic flush;
  logic track_mode;
  logic track;
  logic dd_ready;
  logic signed [TIMING_ERROR_W-1:0] timing_error;
  logic signed [GAIN_ERROR_W-1:0] gain_error;

  logic [2:0] previous_x;
  logic signed [EQ_W-1:0] previous_y;
  logic previous_usable;

  logic signed [LEVEL_W-1:0] level[LANES+1];
  logic signed [EQ_W-1:0] sample[LANES+1];

  logic signed [PRODUCT_W-1:0] late_term[LANES];
  logic signed [PRODUCT_W-1:0] early_term[LANES];
  logic signed [PRODUCT_W-1:0] gain_term[LANES];
  logic [SQUARE_W-1:0] energy_term[LANES];

  logic signed [LANE_T_W+1:0] timing_pair[PAIRS];
  logic signed [LANE_T_W+3:0] tripled_pair[PAIRS];

  logic first_enters;
  logic [1:0] count_valid;
  logic [1:0] count_start;
  logic [COUNT_W-1:0] lane_count;
  logic [COUNT_W-1:0] count_history[SPAN];
  logic [WINDOW_W-1:0] window_count;
  logic sparse;
  logic sparser;
  logic signed [LANE_G_W+1:0] gain_pair[PAIRS];

  logic update_pipe[STAGES];
  logic hold_pipe[STAGES];
  logic [3:0] kp_pipe[STAGES];
  logic [3:0] ki_pipe[STAGES];
  logic [3:0] gain_shift_pipe[STAGES];

  assign flush = !rst_n || cfg.chan_rst;
  assign target = cfg.bank[dec.tag.bank].target;
  assign dd_ready = est.dd_ready;
  assign track = track_mode && est.dd_settled;

  // Select acquire or track shifts by the sync mark
  always_ff @(posedge clk) begin
    if (flush) track_mode <= 1'b0;
    else if (dec.valid && dec.tag.start) track_mode <= 1'b0;
    else if (acq.sync) track_mode <= 1'b1;
  end

  // Keep the last decisions and sample for the first lanes of the next clock
  always_ff @(posedge clk) begin
    if (flush || !dec.valid) begin
      previous_x <= '0;
      previous_y <= '0;
      previous_usable <= 1'b0;
    end else begin
      previous_x <= {dec.x[LANES-1], dec.x[LANES-2], dec.x[LANES-3]};
      previous_y <= $signed(dec.y[LANES-1]);
      previous_usable <= !dec.erase[LANES-1];
    end
  end

  // Form the target levels of every bit and the one before lane 0
  // A restart clock takes x[0] as every bit before lane 0, because its decisions can jump there
  // from the open-start output to the track level.
  always_ff @(posedge clk) begin
    logic [LANES+2:0] bits;
    logic first_usable;
    first_usable = previous_usable && !dec.tag.start;
    bits = {dec.x, dec.tag.start ? 3'b000 : dec.restart ? {3{dec.x[0]}} : previous_x};
    for (int i = 0; i <= LANES; i++) begin
      logic signed [LEVEL_W-1:0] sum;
      sum = '0;
      for (int m = 0; m < TARGET_TAPS; m++) begin
        logic signed [LEVEL_W-1:0] tap;
        tap = LEVEL_W'($signed(target.g[m]));
        sum = bits[i+2-m] ? sum + tap : sum - tap;
      end
      level[i] <= (i == 0 && !first_usable) ? '0 : sum;
    end
    first_enters <= first_usable;
    sample[0] <= first_usable ? previous_y : '0;
    for (int i = 0; i < LANES; i++) sample[i+1] <= $signed(dec.y[i]);
  end

  // Multiply the samples by the levels
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      late_term[i]   <= PRODUCT_W'(sample[i]) * PRODUCT_W'(level[i+1]);
      early_term[i]  <= PRODUCT_W'(sample[i+1]) * PRODUCT_W'(level[i]);
      gain_term[i]   <= PRODUCT_W'(sample[i+1]) * PRODUCT_W'(level[i+1]);
      energy_term[i] <= SQUARE_W'(SQUARE_W'(level[i+1]) * SQUARE_W'(level[i+1]));
    end
  end

  // Count the lanes that carry a level
  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < LANES; i++)
      if ((i > 0 || first_enters) && (level[i] != '0 || level[i+1] != '0)) count += COUNT_W'(1);
    lane_count <= count;
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      count_valid <= '0;
      count_start <= '0;
    end else begin
      count_valid <= {count_valid[0], dec.valid};
      count_start <= {count_start[0], dec.valid && dec.tag.start};
    end
  end

  // Sum the counts of the last 16 valid clocks of the sector
  always_ff @(posedge clk) begin
    if (flush) begin
      for (int n = 0; n < SPAN; n++) count_history[n] <= '0;
      window_count <= '0;
      sparse <= 1'b0;
      sparser <= 1'b0;
    end else if (count_valid[1]) begin
      logic [WINDOW_W-1:0] next;
      if (count_start[1]) begin
        next = WINDOW_W'(lane_count);
        for (int n = 1; n < SPAN; n++) count_history[n] <= '0;
      end else begin
        next = window_count + WINDOW_W'(lane_count) - WINDOW_W'(count_history[SPAN-1]);
        for (int n = 1; n < SPAN; n++) count_history[n] <= count_history[n-1];
      end
      count_history[0] <= lane_count;
      window_count <= next;
      sparse <= next < WINDOW_W'(SPAN / 2 * LANES);
      sparser <= next < WINDOW_W'(SPAN * 3 / 8 * LANES);
    end
  end

  // Take the lane errors and add them in pairs
  always_ff @(posedge clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      logic signed [LANE_T_W-1:0] timing_lane[2];
      logic signed [LANE_G_W-1:0] gain_lane  [2];
      for (int n = 0; n < 2; n++) begin
        timing_lane[n] = LANE_T_W'(late_term[2*p+n]) - LANE_T_W'(early_term[2*p+n]);
        gain_lane[n]   = LANE_G_W'(gain_term[2*p+n]) - (LANE_G_W'(energy_term[2*p+n]) <<< 4);
      end
      begin
        logic signed [LANE_T_W+1:0] pair;
        pair = (LANE_T_W + 2)'(timing_lane[0]) + (LANE_T_W + 2)'(timing_lane[1]);
        timing_pair[p]  <= pair;
        tripled_pair[p] <= (LANE_T_W + 4)'(pair) + ((LANE_T_W + 4)'(pair) <<< 1);
      end
      gain_pair[p]   <= (LANE_G_W + 2)'(gain_lane[0]) + (LANE_G_W + 2)'(gain_lane[1]);
    end
  end

  // Sum the pairs
  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] timing_sum;
    logic signed [GAIN_ERROR_W-1:0] gain_sum;
    logic signed [TRIPLE_W-1:0] tripled;
    timing_sum = '0;
    tripled = '0;
    gain_sum   = '0;
    for (int p = 0; p < PAIRS; p++) begin
      timing_sum += SUM_W'(timing_pair[p]);
      tripled += TRIPLE_W'(tripled_pair[p]);
      gain_sum += GAIN_ERROR_W'(gain_pair[p]);
    end

    // Raise the slope of a sparse data field, tripled within the range of the error. The pairs
    // are tripled a stage earlier, so that no adder follows the sums in this stage.
    if (sparser)
      timing_error <= tripled > TRIPLE_W'(ERROR_MAX) ? TIMING_ERROR_W'(ERROR_MAX)
          : tripled < TRIPLE_W'(ERROR_MIN) ? TIMING_ERROR_W'(ERROR_MIN) : TIMING_ERROR_W'(tripled);
    else if (sparse) timing_error <= TIMING_ERROR_W'(timing_sum) <<< 1;
    else timing_error <= TIMING_ERROR_W'(timing_sum);
    gain_error   <= gain_sum;
  end

  // Carry the update qualifier and the shifts beside the data
  always_ff @(posedge clk) begin
    if (flush) begin
      for (int n = 0; n < STAGES; n++) begin
        update_pipe[n] <= 1'b0;
        hold_pipe[n]   <= 1'b0;
      end
    end else begin
      update_pipe[0] <= dec.valid && !(|dec.erase) && dec.tag.retry != RETRY_FROZEN && dd_ready;
      hold_pipe[0]   <= dec.valid && |dec.erase;
      for (int n = 1; n < STAGES; n++) begin
        update_pipe[n] <= update_pipe[n-1];
        hold_pipe[n]   <= hold_pipe[n-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track) begin
      kp_pipe[0] <= cfg.bank[dec.tag.bank].timing.kp_trk_shift;
      ki_pipe[0] <= cfg.bank[dec.tag.bank].timing.ki_trk_shift;
      gain_shift_pipe[0] <= cfg.bank[dec.tag.bank].gain.trk_shift;
    end else begin
      kp_pipe[0] <= cfg.bank[dec.tag.bank].timing.kp_acq_shift;
      ki_pipe[0] <= cfg.bank[dec.tag.bank].timing.ki_acq_shift;
      gain_shift_pipe[0] <= cfg.bank[dec.tag.bank].gain.acq_shift;
    end
    for (int n = 1; n < STAGES; n++) begin
      kp_pipe[n] <= kp_pipe[n-1];
      ki_pipe[n] <= ki_pipe[n-1];
      gain_shift_pipe[n] <= gain_shift_pipe[n-1];
    end
  end

  assign err.update = update_pipe[STAGES-1];
  assign err.hold = hold_pipe[STAGES-1];
  assign err.timing_error = timing_error;
  assign err.gain_error = gain_error;
  assign err.kp_shift = kp_pipe[STAGES-1];
  assign err.ki_shift = ki_pipe[STAGES-1];
  assign err.gain_shift = gain_shift_pipe[STAGES-1];

endmodule
