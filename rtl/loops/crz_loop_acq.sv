// Preamble acquisition estimator

module crz_loop_acq
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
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

  localparam int unsigned WINDOW = LANES == 8 ? 4 : 8;
  localparam int unsigned LAST_COARSE = LANES == 8 ? 39 : 87;
  localparam int unsigned FIT_SPAN = LANES == 8 ? 40 : 80;
  localparam int unsigned FIT_LATEST = LANES == 8 ? 47 : 95;
  localparam int unsigned DD_WAIT = 12;
  localparam int unsigned DD_HOLD = 100;

  typedef enum logic [1:0] {
    ACQ_IDLE,
    ACQ_SEARCH,
    ACQ_FIT,
    ACQ_DONE
  } acq_state_e;

  logic flush;
  logic start;

  logic [INDEX_W-1:0] index_reg;
  logic [INDEX_W-1:0] index_now;
  logic [1:0] epoch;
  logic [1:0] epoch_now;
  logic seen;
  logic [INDEX_W-1:0] index_pipe[2];
  logic [1:0] epoch_pipe[2];
  logic seen_pipe[2];

  logic signed [SUM_W-1:0] window_i;
  logic signed [SUM_W-1:0] window_q;
  logic window_like;
  logic window_shaped;
  logic window_nearly_shaped;
  logic signed [3:0] window_turn;
  logic window_flagged;
  logic window_balanced;
  logic window_clocks_like;
  logic window_lead_like;
  logic gain_steady;
  logic clock_flag;
  logic signed [U_W-1:0] window_mean;
  logic [GAIN_CODE_W-1:0] window_gain;
  logic [ANGLE_W-3:0] window_angle;
  logic signed [CORDIC_W-1:0] window_x;
  logic signed [CORDIC_W-1:0] trim_x;
  logic window_rail;

  logic verdict_current;
  logic verdict_window;
  logic verdict_accept;
  logic [INDEX_W-1:0] verdict_index;

  acq_state_e state;
  logic fitting;
  logic coarse_found;
  logic give_up;
  logic [INDEX_W-1:0] first_index;
  logic [INDEX_W-1:0] fit_end;
  logic [INDEX_W:0] fit_end_now;
  logic [1:0][F_W-1:0] bank_frequency;
  logic signed [F_W-1:0] zone_frequency;
  logic signed [F_W-1:0] sector_frequency;

  logic signed [19:0] first_phase;
  logic signed [NU_W-1:0] stage_d_nu;
  logic stage_d_like;
  logic signed [PHASE_W-1:0] stage_d_base;
  logic signed [Q_W-1:0] stage_d_guess;
  logic signed [PHASE_W-1:0] estimate_prev;

  logic [INDEX_W-1:0] end_index;
  logic end_known;
  logic [INDEX_W-1:0] dec_index_reg;
  logic [INDEX_W-1:0] dec_index;
  logic dec_start;
  logic [2:0] start_balance;
  logic sector_bank;
  logic sector_frozen;

  logic fit_freq_load;
  logic [15:0] fit_freq_value;
  logic refit_load;
  logic [15:0] refit_value;

  assign flush = !rst_n || cfg.chan_rst;
  assign start = adc.valid && adc.tag.start;

  // Window sums, CORDIC and window tests
  crz_loop_acq_window #(
      .LANES(LANES)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .chan_rst       (cfg.chan_rst),
      .next_data      (next_data),
      .acq_flag       (acq_flag),
      .adc_valid      (adc.valid),
      .adc_erase      (|adc.erase),
      .applied_code   (est.applied_code),
      .gain_now       (est.gain_now),
      .window_i       (window_i),
      .window_q       (window_q),
      .window_like    (window_like),
      .window_shaped  (window_shaped),
      .window_nearly_shaped(window_nearly_shaped),
      .window_turn    (window_turn),
      .window_flagged (window_flagged),
      .window_balanced(window_balanced),
      .window_clocks_like(window_clocks_like),
      .window_lead_like(window_lead_like),
      .gain_steady    (gain_steady),
      .clock_flag     (clock_flag),
      .window_mean    (window_mean),
      .window_gain    (window_gain),
      .window_angle   (window_angle),
      .window_x       (window_x),
      .trim_x         (trim_x),
      .window_rail    (window_rail)
  );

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

  // Bring the index to the clock in which the raw hits arrive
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
    index_pipe[1] <= index_pipe[0];
    epoch_pipe[1] <= epoch_pipe[0];
  end

  // Judge the window that ended two clocks ago, on its own flags
  assign verdict_current = seen_pipe[1] && epoch_pipe[1] == epoch_now && !start;
  assign verdict_index = index_pipe[1];
  assign verdict_window = verdict_current && verdict_index >= INDEX_W'(WINDOW - 1)
      && !window_flagged && window_like;
  assign verdict_accept = verdict_window && window_shaped;

  // A window whose fit would end before FIT_LATEST needs no clock test, so a clean preamble
  // keeps its first window. A later one is anchored over a short fit and must be clean, and so
  // must the clock before it once that clock lies past the same index.
  assign coarse_found = state == ACQ_SEARCH && verdict_window && window_nearly_shaped
      && window_balanced && gain_steady
      && verdict_index <= INDEX_W'(LAST_COARSE)
      && (window_clocks_like || verdict_index <= INDEX_W'(FIT_LATEST - FIT_SPAN))
      && (window_lead_like || verdict_index <= INDEX_W'(FIT_LATEST - FIT_SPAN + WINDOW));
  assign give_up = state == ACQ_SEARCH && verdict_current && !coarse_found
      && verdict_index >= INDEX_W'(LAST_COARSE);

  assign fit_end_now = (INDEX_W + 1)'(verdict_index) + (INDEX_W + 1)'(FIT_SPAN) > (INDEX_W + 1)'(FIT_LATEST)
      ? (INDEX_W + 1)'(FIT_LATEST) : (INDEX_W + 1)'(verdict_index) + (INDEX_W + 1)'(FIT_SPAN);

  // Clamp the zone frequency of both banks
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_frequency[b] = clamp_frequency(cfg.bank[b].timing.freq_default);
    end
  end

  assign zone_frequency = bank_frequency[adc.tag.bank];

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


  assign fitting = state == ACQ_FIT;

  // Hand the turn of the coarse sums to the timing loop in the clock after the find
  always_ff @(posedge clk) begin
    if (flush) est.coarse_step <= 1'b0;
    else est.coarse_step <= coarse_found;
    if (coarse_found) est.coarse_turn <= window_turn;
  end

  // Fit reference, fit and gain
  crz_loop_acq_reference #(
      .LANES(LANES)
  ) u_reference (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_rst        (cfg.chan_rst),
      .start           (start),
      .coarse_found    (coarse_found),
      .next_data       (next_data),
      .index_last      (index_reg),
      .first_index     (first_index),
      .sector_frequency(sector_frequency),
      .applied_code    (est.applied_code),
      .gain_now        (est.gain_now),
      .window_i        (window_i),
      .window_q        (window_q),
      .window_mean     (window_mean),
      .window_gain     (window_gain),
      .window_angle    (window_angle),
      .estimate_prev   (estimate_prev),
      .first_phase     (first_phase),
      .stage_d_nu      (stage_d_nu),
      .stage_d_like    (stage_d_like),
      .stage_d_base    (stage_d_base),
      .stage_d_guess   (stage_d_guess)
  );

  crz_loop_acq_fit #(
      .LANES(LANES)
  ) u_fit (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_rst        (cfg.chan_rst),
      .start           (start),
      .coarse_found    (coarse_found),
      .fitting         (fitting),
      .clock_flag      (clock_flag),
      .index_last      (index_reg),
      .first_index     (first_index),
      .fit_end         (fit_end),
      .verdict_index   (verdict_index),
      .bank_frequency  (bank_frequency),
      .start_bank      (adc.tag.bank),
      .sector_frequency(sector_frequency),
      .first_phase     (first_phase),
      .stage_d_nu      (stage_d_nu),
      .stage_d_like    (stage_d_like),
      .stage_d_base    (stage_d_base),
      .stage_d_guess   (stage_d_guess),
      .estimate_prev   (estimate_prev),
      .fit             (est.fit),
      .fit_target      (est.fit_target),
      .freq_load       (fit_freq_load),
      .freq_value      (fit_freq_value)
  );

  crz_loop_acq_refit #(
      .LANES(LANES)
  ) u_refit (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_rst        (cfg.chan_rst),
      .start           (start),
      .start_frozen    (start && adc.tag.retry == RETRY_FROZEN),
      .coarse_found    (coarse_found),
      .fitting         (fitting),
      .clock_flag      (clock_flag),
      .next_data       (next_data),
      .index_last      (index_reg),
      .first_index     (first_index),
      .fit_end         (fit_end),
      .applied_code    (est.applied_code),
      .sector_frequency(sector_frequency),
      .first_phase     (first_phase),
      .stage_d_nu      (stage_d_nu),
      .stage_d_like    (stage_d_like),
      .stage_d_base    (stage_d_base),
      .refit_load      (refit_load),
      .refit_value     (refit_value)
  );

  // Hand over the fit's frequency when it ends, then the second pass's in its place
  assign est.freq_load = fit_freq_load || refit_load;
  assign est.freq_value = refit_load ? refit_value : fit_freq_value;

  crz_loop_acq_gain #(
      .LANES(LANES)
  ) u_gain (
      .clk           (clk),
      .rst_n         (rst_n),
      .chan_rst      (cfg.chan_rst),
      .start         (start),
      .index_now     (index_now),
      .coarse_found  (coarse_found),
      .give_up       (give_up),
      .fitting       (fitting),
      .verdict_accept(verdict_accept),
      .verdict_index (verdict_index),
      .gain_steady   (gain_steady),
      .first_index   (first_index),
      .fit_end       (fit_end),
      .fit_end_now   (fit_end_now),
      .window_gain   (window_gain),
      .window_x      (window_x),
      .trim_x        (trim_x),
      .angle_high    (window_angle[10:5]),
      .window_rail   (window_rail),
      .acq_level     (cfg.bank[sector_bank].gain.acq_level),
      .acq_ripple    (cfg.bank[sector_bank].gain.acq_ripple),
      .gain_default  (cfg.bank[sector_bank].gain.gain_default),
      .gain_load     (est.gain_load),
      .gain_value    (est.gain_value)
  );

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
