// Acquisition estimator gain value

module crz_loop_acq_gain
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
  import crz_loop_fit_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          chan_rst,
    input  logic                          start,
    input  logic        [    INDEX_W-1:0] index_now,
    input  logic                          coarse_found,
    input  logic                          give_up,
    input  logic                          fitting,
    input  logic                          verdict_accept,
    input  logic        [    INDEX_W-1:0] verdict_index,
    input  logic                          gain_steady,
    input  logic        [    INDEX_W-1:0] first_index,
    input  logic        [    INDEX_W-1:0] fit_end,
    input  logic        [      INDEX_W:0] fit_end_now,
    input  logic        [GAIN_CODE_W-1:0] window_gain,
    input  logic signed [   CORDIC_W-1:0] window_x,
    input  logic signed [   CORDIC_W-1:0] trim_x,
    input  logic        [            5:0] angle_high,
    input  logic                          window_rail,
    input  logic        [           12:0] acq_level,
    input  logic        [            2:0] acq_ripple,
    input  logic        [GAIN_CODE_W-1:0] gain_default,
    output logic                          gain_load,
    output logic        [GAIN_CODE_W-1:0] gain_value
);

  localparam int unsigned TRIM_LEVEL = 93;
  localparam int unsigned GAIN_SPAN = LANES == 8 ? 8 : 21;
  localparam int unsigned GAIN_DELAY = LANES == 8 ? 8 : 10;
  localparam int unsigned GAIN_WINDOWS_MAX = 32;
  localparam int unsigned LOG_W = 13;
  localparam int unsigned GAIN_SUM_W = 21;
  localparam int unsigned AVERAGE_W = GAIN_SUM_W + 17;
  localparam int unsigned PIPE_DEPTH = 6;

  typedef struct packed {
    logic       zero;
    logic [3:0] exponent;
    logic [5:0] mantissa;
  } log_split_t;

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

  // 64 cos(2 pi k / 64), rounded
  localparam logic signed [7:0] RIPPLE_COS[64] = '{
      8'sd64, 8'sd64, 8'sd63, 8'sd61, 8'sd59, 8'sd56, 8'sd53, 8'sd49,
      8'sd45, 8'sd41, 8'sd36, 8'sd30, 8'sd24, 8'sd19, 8'sd12, 8'sd6,
      8'sd0, -8'sd6, -8'sd12, -8'sd19, -8'sd24, -8'sd30, -8'sd36, -8'sd41,
      -8'sd45, -8'sd49, -8'sd53, -8'sd56, -8'sd59, -8'sd61, -8'sd63, -8'sd64,
      -8'sd64, -8'sd64, -8'sd63, -8'sd61, -8'sd59, -8'sd56, -8'sd53, -8'sd49,
      -8'sd45, -8'sd41, -8'sd36, -8'sd30, -8'sd24, -8'sd19, -8'sd12, -8'sd6,
      8'sd0, 8'sd6, 8'sd12, 8'sd19, 8'sd24, 8'sd30, 8'sd36, 8'sd41,
      8'sd45, 8'sd49, 8'sd53, 8'sd56, 8'sd59, 8'sd61, 8'sd63, 8'sd64
  };

  logic flush;
  logic gain_window_pipe[PIPE_DEPTH];
  logic gain_late_pipe[PIPE_DEPTH];
  logic gain_coarse_pipe[PIPE_DEPTH];
  logic [GAIN_CODE_W-1:0] gain_code_pipe[PIPE_DEPTH];
  logic [LOG_W-1:0] level;
  logic [LOG_W-1:0] trim_level;
  logic signed [11:0] ripple_level;
  logic signed [GAIN_SUM_W-1:0] window_value;
  logic signed [GAIN_SUM_W-1:0] gain_sum;
  logic [5:0] gain_count;
  logic [GAIN_CODE_W-1:0] average_code;
  logic [GAIN_CODE_W-1:0] coarse_code;
  logic gain_pending;
  logic [INDEX_W-1:0] gain_index;
  logic gain_late_used;
  logic gain_late_load[2];
  logic [GAIN_CODE_W-1:0] gain_late_value[2];
  logic give_up_seen;

  assign flush = !rst_n || chan_rst;

  // Read every early window against the code applied to it
  always_ff @(posedge clk) begin
    logic qualifies;
    logic [INDEX_W:0] first_now;
    logic [INDEX_W:0] load_clock;
    first_now = (INDEX_W + 1)'(coarse_found ? verdict_index : first_index);
    load_clock = first_now + (INDEX_W + 1)'(GAIN_SPAN);
    qualifies = coarse_found || (verdict_accept && gain_steady && fitting
        && (INDEX_W + 1)'(verdict_index) >= first_now);
    if (flush || start) begin
      for (int n = 0; n < PIPE_DEPTH; n++) begin
        gain_window_pipe[n] <= 1'b0;
        gain_late_pipe[n]   <= 1'b0;
        gain_coarse_pipe[n] <= 1'b0;
      end
    end else begin
      gain_coarse_pipe[0] <= coarse_found;
      gain_window_pipe[0] <= qualifies
          && (INDEX_W + 1)'(verdict_index) + (INDEX_W + 1)'(GAIN_DELAY) <= load_clock;
      gain_late_pipe[0] <= qualifies
          && (INDEX_W + 1)'(verdict_index) + (INDEX_W + 1)'(GAIN_DELAY) > load_clock
          && (INDEX_W + 1)'(verdict_index) <= (coarse_found ? fit_end_now : (INDEX_W + 1)'(fit_end));
      for (int n = 1; n < PIPE_DEPTH; n++) begin
        gain_window_pipe[n] <= gain_window_pipe[n-1];
        gain_late_pipe[n]   <= gain_late_pipe[n-1];
        gain_coarse_pipe[n] <= gain_coarse_pipe[n-1];
      end
    end
    gain_code_pipe[0] <= window_gain;
    for (int n = 1; n < PIPE_DEPTH; n++) gain_code_pipe[n] <= gain_code_pipe[n-1];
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
    level <= log_level(log_split(window_x));
    trim_level <= log_level(log_split(trim_x));
  end

  // Take out the folded third harmonic, which reads low at the bit centres. A window with a rail
  // sample keeps it, because its clipped peaks read low at any phase.
  always_ff @(posedge clk) begin
    logic signed [7:0] ripple_cos;
    ripple_cos = RIPPLE_COS[{~angle_high[5], angle_high[4:0]}];
    if (window_rail) ripple_level <= '0;
    else ripple_level <= (12'($signed({1'b0, acq_ripple})) * 12'(ripple_cos) + 12'sd4) >>> 3;
  end

  // Form the gain value of each window, and the code of the coarse window alone
  always_ff @(posedge clk) begin
    logic signed [GAIN_SUM_W-1:0] value;
    logic [LOG_W:0] window_level;

    // Read the coarse window without its first group, which follows erased track and reads high
    window_level = gain_coarse_pipe[PIPE_DEPTH-2]
        ? (LOG_W + 1)'(trim_level) + (LOG_W + 1)'(TRIM_LEVEL) : (LOG_W + 1)'(level);
    value = (GAIN_SUM_W'(gain_code_pipe[PIPE_DEPTH-2]) <<< 3) + GAIN_SUM_W'(acq_level)
        - GAIN_SUM_W'(window_level) - GAIN_SUM_W'(ripple_level);
    window_value <= value;
    if (gain_coarse_pipe[PIPE_DEPTH-2]) coarse_code <= gain_code_of(AVERAGE_W'(value));
  end

  // Average the gain values and load once, or load a late window alone
  always_ff @(posedge clk) begin
    if (flush || start) begin
      gain_sum <= '0;
      gain_count <= '0;
      gain_pending <= 1'b0;
      gain_late_used <= 1'b0;
      gain_late_load[0] <= 1'b0;
      gain_late_load[1] <= 1'b0;
    end else begin
      if (coarse_found) gain_pending <= 1'b1;
      if (gain_pending && index_now == gain_index) gain_pending <= 1'b0;
      if (gain_window_pipe[PIPE_DEPTH-1] && gain_count < 6'(GAIN_WINDOWS_MAX)) begin
        gain_sum   <= gain_sum + window_value;
        gain_count <= gain_count + 1'b1;
      end
      gain_late_load[0] <= 1'b0;
      if (gain_late_pipe[PIPE_DEPTH-1] && gain_count == '0 && !gain_late_used) begin
        gain_late_used <= 1'b1;
        gain_late_load[0] <= 1'b1;
        gain_late_value[0] <= gain_code_of(AVERAGE_W'(window_value));
      end
      gain_late_load[1]  <= gain_late_load[0];
      gain_late_value[1] <= gain_late_value[0];
    end
  end

  function automatic logic [GAIN_CODE_W-1:0] gain_code_of(logic signed [AVERAGE_W-1:0] total);
    logic signed [AVERAGE_W-1:0] code;
    code = (total + 4) >>> 3;
    return code < 0 ? '0 : code > 255 ? 8'd255 : 8'(code);
  endfunction

  // Register the average a clock before the load. The last window averaged reaches the sum at
  // least one clock before the load clock, so the registered code is that of the load.
  function automatic logic [GAIN_CODE_W-1:0] average_of(logic signed [GAIN_SUM_W-1:0] sum,
                                                        logic [5:0] count);
    logic signed [AVERAGE_W-1:0] average;
    average = AVERAGE_W'(sum) * AVERAGE_W'($signed({1'b0, FIT_RECIPROCAL[count]}));
    return gain_code_of(average >>> 15);
  endfunction

  always_ff @(posedge clk) average_code <= average_of(gain_sum, gain_count);

  always_ff @(posedge clk) begin
    if (flush || start) give_up_seen <= 1'b0;
    else give_up_seen <= give_up;
  end

  always_comb begin
    gain_load  = 1'b0;
    gain_value = gain_default;
    if (!start) begin
      if (gain_pending && index_now == gain_index && (LANES == 8 || gain_count != '0)) begin
        gain_load  = 1'b1;
        gain_value = LANES == 8 ? coarse_code : average_code;
      end else if (gain_late_load[1]) begin
        gain_load  = 1'b1;
        gain_value = gain_late_value[1];
      end else if (give_up_seen) begin
        gain_load = 1'b1;
      end
    end
  end

endmodule
