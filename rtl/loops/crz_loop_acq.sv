// Preamble acquisition estimator

module crz_loop_acq
  import crz_pkg::*;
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
  localparam int unsigned WINDOW = 8 / GROUPS;
  localparam int unsigned LOOK = 8 / LANES;
  localparam int unsigned LAST_INDEX = 192 / LANES - 1;
  localparam int unsigned DRIFT = LANES == 8 ? 12 : 16;
  localparam int unsigned DRIFT_GAP = LANES == 8 ? 24 : 64;
  localparam int unsigned FIRST_INDEX = 5;
  localparam int unsigned ENERGY_MIN = 48;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned INDEX_MAX = 2 ** INDEX_W - 1;
  localparam int unsigned DIFF_W = ADC_W + 1;
  localparam int unsigned CLOCK_W = DIFF_W + 2;
  localparam int unsigned SUM_W = 12;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned ANGLE_W = 13;
  localparam int unsigned FLAG_DEPTH = WINDOW + LOOK - 1;
  // Clocks from a window's verdict to its CORDIC result
  localparam int unsigned RESULT_WAIT = 3 - LOOK;
  // Acquisition end index after an accepted first window, from its verdict index
  localparam int unsigned END_AFTER_FIRST = DRIFT_GAP + 8 - LOOK;
  localparam int unsigned END_NO_WINDOW = LAST_INDEX + 7;
  localparam int unsigned DD_WAIT = 12;
  // Decision clocks with acquire shifts after the updates begin
  localparam int unsigned DD_HOLD = 100;

  typedef enum logic [2:0] {
    ACQ_IDLE,
    ACQ_SEARCH,
    ACQ_SECOND,
    ACQ_THIRD,
    ACQ_DONE
  } acq_state_e;

  typedef struct packed {
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [ANGLE_W-1:0]         z;
  } cordic_t;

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

  logic flush;
  logic start;

  logic signed [DIFF_W-1:0] diff02[GROUPS];
  logic signed [DIFF_W-1:0] diff31[GROUPS];
  logic signed [DIFF_W-1:0] sum02[GROUPS];
  logic signed [DIFF_W-1:0] sum13[GROUPS];

  logic signed [CLOCK_W-1:0] clock_i;
  logic signed [CLOCK_W-1:0] clock_q;
  logic [CLOCK_W-1:0] clock_e;
  logic [CLOCK_W-1:0] clock_r;
  logic signed [CLOCK_W-1:0] hist_i[WINDOW];
  logic signed [CLOCK_W-1:0] hist_q[WINDOW];
  logic [CLOCK_W-1:0] hist_e[WINDOW];
  logic [CLOCK_W-1:0] hist_r[WINDOW];

  logic signed [SUM_W-1:0] window_i;
  logic signed [SUM_W-1:0] window_q;
  logic signed [SUM_W-1:0] window_ni;
  logic signed [SUM_W-1:0] window_nq;
  logic [SUM_W-1:0] window_e;
  logic [SUM_W-1:0] window_r;
  logic like_r;
  logic like_hist[LOOK];

  cordic_t cordic[4];

  logic [INDEX_W-1:0] index_reg;
  logic [INDEX_W-1:0] index_now;
  logic [1:0] epoch;
  logic [1:0] epoch_now;
  logic seen;
  logic [INDEX_W-1:0] index_pipe[2];
  logic [1:0] epoch_pipe[2];
  logic seen_pipe[2];
  logic valid_pipe[2];
  logic clock_flag;
  logic flag_hist[FLAG_DEPTH];
  logic window_flagged;

  logic verdict_live;
  logic verdict_valid;
  logic verdict_accept;
  logic [INDEX_W-1:0] verdict_index;
  logic [1:0] verdict_epoch;
  logic verdict_current;

  acq_state_e state;
  logic [INDEX_W-1:0] first_index;
  logic [INDEX_W-1:0] end_index;
  logic end_known;
  logic first_pipe[RESULT_WAIT];
  logic second_pipe[RESULT_WAIT];
  logic third_pipe[RESULT_WAIT];
  logic first_found;
  logic second_found;
  logic third_found;
  logic give_up;

  logic [INDEX_W-1:0] dec_index_reg;
  logic [INDEX_W-1:0] dec_index;
  logic dec_start;
  logic [2:0] start_balance;
  logic sector_bank;
  logic sector_frozen;

  assign flush = !rst_n || cfg.chan_rst;
  assign start = adc.valid && adc.tag.start;

  // Form the quadrature pairs of each group from the samples of the next clock
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic signed [DIFF_W-1:0] w[4];
      for (int n = 0; n < 4; n++) w[n] = DIFF_W'($signed(next_data[4*g+n]));
      diff02[g] <= w[0] - w[2];
      diff31[g] <= w[3] - w[1];
      sum02[g]  <= w[0] + w[2];
      sum13[g]  <= w[1] + w[3];
    end
  end

  // Sum the groups of a clock
  always_ff @(posedge clk) begin
    logic signed [CLOCK_W-1:0] total_i;
    logic signed [CLOCK_W-1:0] total_q;
    logic [CLOCK_W-1:0] total_e;
    logic [CLOCK_W-1:0] total_r;
    total_i = '0;
    total_q = '0;
    total_e = '0;
    total_r = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total_i += CLOCK_W'(diff02[g]);
      total_q += CLOCK_W'(diff31[g]);
      total_e += magnitude_of(diff02[g]) + magnitude_of(diff31[g]);
      total_r += magnitude_of(sum02[g]) + magnitude_of(sum13[g]);
    end
    clock_i <= total_i;
    clock_q <= total_q;
    clock_e <= total_e;
    clock_r <= total_r;
  end

  function automatic logic [CLOCK_W-1:0] magnitude_of(logic signed [DIFF_W-1:0] value);
    return value[DIFF_W-1] ? CLOCK_W'(-value) : CLOCK_W'(value);
  endfunction

  // Slide the window sums over the last WINDOW clocks
  always_ff @(posedge clk) begin
    if (flush) begin
      for (int n = 0; n < WINDOW; n++) begin
        hist_i[n] <= '0;
        hist_q[n] <= '0;
        hist_e[n] <= '0;
        hist_r[n] <= '0;
      end
      window_i  <= '0;
      window_q  <= '0;
      window_ni <= '0;
      window_nq <= '0;
      window_e  <= '0;
      window_r  <= '0;
    end else begin
      hist_i[0] <= clock_i;
      hist_q[0] <= clock_q;
      hist_e[0] <= clock_e;
      hist_r[0] <= clock_r;
      for (int n = 1; n < WINDOW; n++) begin
        hist_i[n] <= hist_i[n-1];
        hist_q[n] <= hist_q[n-1];
        hist_e[n] <= hist_e[n-1];
        hist_r[n] <= hist_r[n-1];
      end
      window_i  <= window_i + SUM_W'(clock_i) - SUM_W'(hist_i[WINDOW-1]);
      window_q  <= window_q + SUM_W'(clock_q) - SUM_W'(hist_q[WINDOW-1]);
      window_ni <= window_ni - SUM_W'(clock_i) + SUM_W'(hist_i[WINDOW-1]);
      window_nq <= window_nq - SUM_W'(clock_q) + SUM_W'(hist_q[WINDOW-1]);
      window_e  <= window_e + SUM_W'(clock_e) - SUM_W'(hist_e[WINDOW-1]);
      window_r  <= window_r + SUM_W'(clock_r) - SUM_W'(hist_r[WINDOW-1]);
    end
  end

  // Test the window for the 2T pattern
  always_ff @(posedge clk) begin
    like_r <= (window_e >= window_r + (window_r << 1)) && (window_e >= SUM_W'(ENERGY_MIN));
  end

  assign like_hist[0] = like_r;

  for (genvar n = 1; n < LOOK; n++) begin : g_like_delay
    always_ff @(posedge clk) like_hist[n] <= like_hist[n-1];
  end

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

  always_ff @(posedge clk) begin
    cordic_t first_value;
    if (!window_i[SUM_W-1]) begin
      first_value.x = CORDIC_W'(window_i) <<< 3;
      first_value.y = CORDIC_W'(window_q) <<< 3;
      first_value.z = '0;
    end else begin
      first_value.x = CORDIC_W'(window_ni) <<< 3;
      first_value.y = CORDIC_W'(window_nq) <<< 3;
      first_value.z = ANGLE_W'(4096);
    end
    cordic[0] <= rotate(rotate(first_value, 0), 1);
    for (int s = 1; s < 4; s++) cordic[s] <= rotate(rotate(cordic[s-1], 2 * s), 2 * s + 1);
  end

  assign est.angle = cordic[3].z[10:0];
  assign est.magnitude = 11'(cordic[3].x >>> 3);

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

  // Bring the index and valid bit to the clock in which the flags arrive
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
    index_pipe[1] <= index_pipe[0];
    epoch_pipe[1] <= epoch_pipe[0];
    valid_pipe[1] <= valid_pipe[0];
  end

  assign clock_flag = (|acq_flag) || !valid_pipe[1];

  always_ff @(posedge clk) begin
    flag_hist[0] <= clock_flag;
    for (int n = 1; n < FLAG_DEPTH; n++) flag_hist[n] <= flag_hist[n-1];
  end

  always_comb begin
    window_flagged = clock_flag;
    for (int n = 0; n < FLAG_DEPTH; n++) window_flagged |= flag_hist[n];
  end

  // Judge the window that ended LOOK clocks before the newest flags; the verdict index is the
  // index of that window's last look-ahead clock
  always_ff @(posedge clk) begin
    if (flush) begin
      verdict_live <= 1'b0;
    end else begin
      verdict_live <= seen_pipe[1];
    end
    verdict_valid  <= index_pipe[1] >= INDEX_W'(WINDOW + FIRST_INDEX - 1 + LOOK);
    verdict_accept <= !window_flagged && like_hist[LOOK-1];
    verdict_index  <= index_pipe[1];
    verdict_epoch  <= epoch_pipe[1];
  end

  // Step through the two measurements of a sector
  assign verdict_current = verdict_live && verdict_epoch == epoch;
  assign first_found = state == ACQ_SEARCH && verdict_current && verdict_valid && verdict_accept
      && verdict_index <= INDEX_W'(LAST_INDEX + LOOK);
  assign give_up = state == ACQ_SEARCH && verdict_current && !first_found
      && verdict_index >= INDEX_W'(LAST_INDEX + LOOK);
  assign second_found = state == ACQ_SECOND && verdict_current && verdict_valid && verdict_accept
      && verdict_index == first_index + INDEX_W'(DRIFT);
  assign third_found = state == ACQ_THIRD && verdict_current && verdict_valid && verdict_accept
      && verdict_index == first_index + INDEX_W'(DRIFT_GAP);

  always_ff @(posedge clk) begin
    if (flush) begin
      state <= ACQ_IDLE;
      end_known <= 1'b0;
    end else if (start) begin
      state <= adc.tag.retry == RETRY_FROZEN ? ACQ_IDLE : ACQ_SEARCH;
      end_known <= 1'b0;
    end else begin
      case (state)
        ACQ_SEARCH: begin
          if (first_found) begin
            state <= ACQ_SECOND;
            first_index <= verdict_index;
            end_index <= verdict_index + INDEX_W'(END_AFTER_FIRST);
            end_known <= 1'b1;
          end else if (give_up) begin
            state <= ACQ_DONE;
            end_index <= INDEX_W'(END_NO_WINDOW);
            end_known <= 1'b1;
          end
        end
        ACQ_SECOND: begin
          if (verdict_current && verdict_index >= first_index + INDEX_W'(DRIFT)) begin
            state <= ACQ_THIRD;
          end
        end
        ACQ_THIRD: begin
          if (verdict_current && verdict_index >= first_index + INDEX_W'(DRIFT_GAP)) begin
            state <= ACQ_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // Hold the result pulses until the CORDIC has the window
  always_ff @(posedge clk) begin
    if (flush || start) begin
      for (int n = 0; n < RESULT_WAIT; n++) begin
        first_pipe[n]  <= 1'b0;
        second_pipe[n] <= 1'b0;
        third_pipe[n]  <= 1'b0;
      end
    end else begin
      first_pipe[0]  <= first_found;
      second_pipe[0] <= second_found;
      third_pipe[0]  <= third_found;
      for (int n = 1; n < RESULT_WAIT; n++) begin
        first_pipe[n]  <= first_pipe[n-1];
        second_pipe[n] <= second_pipe[n-1];
        third_pipe[n]  <= third_pipe[n-1];
      end
    end
  end

  assign est.first = first_pipe[RESULT_WAIT-1] && !start;
  assign est.second = second_pipe[RESULT_WAIT-1] && !start;
  assign est.third = third_pipe[RESULT_WAIT-1] && !start;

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
  assign est.sector_bank = sector_bank;
  assign est.sector_frozen = sector_frozen;
  assign est.same_sector = start_balance == '0;
  assign est.dd_ready = end_known && index_reg >= end_index
      && {1'b0, dec_index} >= {1'b0, end_index} + (INDEX_W + 1)'(DD_WAIT);
  assign est.dd_settled = est.dd_ready
      && {1'b0, dec_index} >= {1'b0, end_index} + (INDEX_W + 1)'(DD_WAIT + DD_HOLD);

endmodule
