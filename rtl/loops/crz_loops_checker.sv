// Gain and timing loop checker

module crz_loops_checker
  import crz_pkg::*;
#(
    parameter int unsigned STATE_W  = 24,
    parameter int unsigned STEP_MAX = 16,
    parameter int unsigned AHEAD_N  = 1,
    parameter int unsigned AHEAD_W  = 1,
    parameter int unsigned RANGE_N  = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           chan_rst,
    input logic        [PHASE_CODE_W-1:0] phase_code,
    input logic signed [      FREQ_W-1:0] freq,
    input logic        [     STATE_W-1:0] integrator,
    input logic                           hold,
    input logic                           update,
    input logic                           excused,
    input logic        [     AHEAD_N-1:0] ahead_check,
    input logic        [     AHEAD_W-1:0] ahead_value    [AHEAD_N],
    input logic        [     AHEAD_W-1:0] ahead_reference[AHEAD_N],
    input logic        [     RANGE_N-1:0] range_check,
    input logic signed [              63:0] range_value    [RANGE_N],
    input logic        [               6:0] range_width    [RANGE_N]
);

  logic [PHASE_CODE_W-1:0] previous_phase;
  logic [PHASE_CODE_W-1:0] phase_step;
  logic [PHASE_CODE_W-1:0] phase_back;
  logic settled;

  always_ff @(posedge clk) begin
    previous_phase <= phase_code;
    settled <= rst_n;
  end

  assign phase_step = phase_code - previous_phase;
  assign phase_back = previous_phase - phase_code;

  // The gain loop binds constant phase and frequency, so these two hold trivially there
  assert property (@(posedge clk) !settled || !rst_n
                   || phase_step <= PHASE_CODE_W'(STEP_MAX)
                   || phase_back <= PHASE_CODE_W'(STEP_MAX));

  assert property (@(posedge clk) !rst_n
                   || (freq >= -FREQ_W'(2 ** 15) && freq <= FREQ_W'(2 ** 15 - 1)));

  // A hold never updates the integrator
  assert property (@(posedge clk) !(rst_n && hold && update));

  // The integrator changes only through an update, a start or an acquisition load
  assert property (@(posedge clk) disable iff (!rst_n || chan_rst)
                   !update && !excused |=> integrator == $past(
      integrator
  ));

  // Every look-ahead register equals the value it stands for
  for (genvar i = 0; i < int'(AHEAD_N); i++) begin : g_ahead
    a_ahead :
    assert property (@(posedge clk) disable iff (!rst_n || chan_rst)
                     !ahead_check[i] || ahead_value[i] == ahead_reference[i])
    else $error("look-ahead register %0d differs from its value", i);
  end

  // Every value held in fewer bits than its full width fits them
  for (genvar i = 0; i < int'(RANGE_N); i++) begin : g_range
    logic signed [63:0] top;
    assign top = range_value[i] >>> (range_width[i] - 7'd1);
    a_range :
    assert property (@(posedge clk) disable iff (!rst_n || chan_rst)
                     !range_check[i] || top == '0 || top == '1)
    else $error("value %0d leaves its %0d bits", i, range_width[i]);
  end

endmodule

`ifndef SYNTHESIS
bind crz_timing_loop crz_loops_checker #(
    .STATE_W (24),
    .STEP_MAX(PHASE_STEP_MAX)
) u_loops_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .chan_rst       (cfg.chan_rst),
    .phase_code     (phase_code),
    .freq           (freq),
    .integrator     (integrator),
    .hold           (term_hold),
    .update         (apply),
    .excused        (est.start || est.freq_load),
    .ahead_check    ('0),
    .ahead_value    ('{default: '0}),
    .ahead_reference('{default: '0}),
    .range_check    ('0),
    .range_value    ('{default: '0}),
    .range_width    ('{default: 7'd64})
);

bind crz_gain_loop crz_loops_checker #(
    .STATE_W(20)
) u_loops_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .chan_rst       (cfg.chan_rst),
    .phase_code     ('0),
    .freq           ('0),
    .integrator     (accumulator),
    .hold           (term_hold),
    .update         (apply),
    .excused        (between || est.gain_load),
    .ahead_check    ('0),
    .ahead_value    ('{default: '0}),
    .ahead_reference('{default: '0}),
    .range_check    ('0),
    .range_value    ('{default: '0}),
    .range_width    ('{default: 7'd64})
);

bind crz_loop_acq_fit crz_loops_checker #(
    .STATE_W(1),
    .AHEAD_N(9),
    .AHEAD_W(64),
    .RANGE_N(9)
) u_loops_checker (
    .clk(clk),
    .rst_n(!flush),
    .chan_rst(1'b0),
    .phase_code('0),
    .freq('0),
    .integrator('0),
    .hold(1'b0),
    .update(1'b0),
    .excused(1'b1),
    .ahead_check({start, !start, cancel_fit[1], {6{fit_data}}}),
    .ahead_value(
    '{
        64'(phase_y),
        64'(phase_k),
        64'(frequency_y),
        64'(frequency_k),
        64'(phase_weight),
        64'(frequency_weight),
        64'(cancel_k),
        64'(landing_prior),
        64'(landing_prior_start)
    }
    ),
    .ahead_reference(
    '{
        64'(fit_a(fit_limit_of(fit_count))),
        64'(fit_b(fit_limit_of(fit_count))),
        64'(fit_cf(fit_limit_of(fit_count))),
        64'(fit_df(fit_limit_of(fit_count))),
        64'(fit_a(fit_limit_of(fit_count))) + 64'(fit_b(fit_limit_of(fit_count))) * 64'(fit_time),
        64'(fit_cf(fit_limit_of(fit_count))) + 64'(fit_df(fit_limit_of(fit_count))) * 64'(fit_time),
        64'(cancel_q[1]) * 64'(cancel_time[1]),
        64'(prior_phase(sector_frequency, 9'(index_next) + 9'd5 - 9'(first_index), WINDOW)),
        64'(prior_phase(sector_frequency, 9'd5 - 9'(first_index), WINDOW))
    }
    ),
    .range_check({
        {8{fit_data}},
        fit_data && stage_d_like && stage_d_nu < NU_W'(NU_LIMIT) && stage_d_nu > -NU_W'(NU_LIMIT)
    }),
    .range_value('{
        (64'(stage_d_nu) + 64'(stage_d_base)) >>> 6,
        64'(stage_d_guess),
        64'(stage_d_guess) - 64'(observation),
        64'(sum_y) + (cancel_fit[1] && clock_flag ? 64'(cancel_q[1]) : 64'sd0),
        64'(sum_k) + (cancel_fit[1] && clock_flag ? 64'(cancel_k) : 64'sd0),
        64'(base_y) + 64'(observation),
        64'(base_k) + 64'(observation) * 64'(fit_time),
        64'(phase_y) * 64'(base_y) + 64'(phase_k) * 64'(base_k)
            + 64'(observation) * 64'(phase_weight),
        64'(frequency_y) * 64'(base_y) + 64'(frequency_k) * 64'(base_k)
            + 64'(observation) * 64'(frequency_weight)
    }),
    .range_width('{
        7'(OBSERVATION_W),
        7'(OBSERVATION_W),
        7'(CANCEL_W),
        7'(SUM_Y_W),
        7'(SUM_K_W),
        7'(SUM_Y_W),
        7'(SUM_K_W),
        7'(PHASE_SUM_W),
        7'(FREQUENCY_SUM_W)
    })
);

bind crz_loop_acq_refit crz_loops_checker #(
    .STATE_W(1),
    .AHEAD_N(2),
    .AHEAD_W(64),
    .RANGE_N(4)
) u_loops_checker (
    .clk(clk),
    .rst_n(!flush),
    .chan_rst(1'b0),
    .phase_code('0),
    .freq('0),
    .integrator('0),
    .hold(1'b0),
    .update(1'b0),
    .excused(1'b1),
    .ahead_check({stage_valid[1], stage_valid[1]}),
    .ahead_value('{64'(denominator), 64'(numerator)}),
    .ahead_reference('{
        64'(sum_count) * (64'(sum_square) + 64'(PRIOR)) - 64'(sum_time) * 64'(sum_time),
        64'(sum_count) * 64'(sum_moment) - 64'(sum_time) * 64'(sum_value)
    }),
    .range_check({{2{coarse_seen}}, stage_valid[1], stage_valid[3]}),
    .range_value('{
        64'(sum_value) + (replay_term.valid ? 64'(replay_term.value) : 64'sd0)
            + (bridge_term.valid ? 64'(bridge_term.value) : 64'sd0)
            + (fit_add && !clock_flag ? 64'(fit_add_value) : 64'sd0),
        64'(sum_moment) + (replay_term.valid ? 64'(replay_term.moment) : 64'sd0)
            + (bridge_term.valid ? 64'(bridge_term.moment) : 64'sd0)
            + (fit_add && !clock_flag ? 64'(fit_moment) : 64'sd0),
        64'(sum_count) * (64'(sum_square) + 64'(PRIOR)),
        64'(numerator_pipe[1]) * 64'(inverse)
    }),
    .range_width('{
        7'(VALUE_SUM_W),
        7'(MOMENT_SUM_W),
        7'(DENOMINATOR_W),
        7'(SLOPE_W)
    })
);

bind crz_loop_acq_gain crz_loops_checker #(
    .STATE_W(1),
    .AHEAD_N(1),
    .AHEAD_W(GAIN_CODE_W)
) u_loops_checker (
    .clk(clk),
    .rst_n(!flush),
    .chan_rst(1'b0),
    .phase_code('0),
    .freq('0),
    .integrator('0),
    .hold(1'b0),
    .update(1'b0),
    .excused(1'b1),
    .ahead_check(gain_pending && index_now == gain_index && (LANES == 8 || gain_count != '0)),
    .ahead_value('{LANES == 8 ? coarse_code : average_code}),
    .ahead_reference('{LANES == 8 ? gain_code_of(AVERAGE_W'(window_value))
        : average_of(gain_sum, gain_count)}),
    .range_check('0),
    .range_value('{default: '0}),
    .range_width('{default: 7'd64})
);
`endif
