// VGA gain loop

module crz_gain_loop
  import crz_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           crz_cfg_if.unit                        cfg,
           crz_acq_est_if.dst                     est,
           crz_loop_err_if.gain                   err,
    output logic                [GAIN_CODE_W-1:0] gain_code
);

  localparam int unsigned GA_W = GAIN_CODE_W + 12;
  localparam int unsigned TERM_W = GAIN_ERROR_W + 6;
  localparam int unsigned LOG_W = 13;
  localparam int unsigned DIFF_W = LOG_W + 2;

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

  logic update;
  logic hold;
  logic signed [GAIN_ERROR_W-1:0] gain_error;
  logic [3:0] gain_shift;

  logic [GA_W-1:0] accumulator;
  logic signed [TERM_W-1:0] term;
  logic term_valid;
  logic term_hold;
  logic apply;

  logic log_valid;
  logic log_zero;
  logic [3:0] exponent;
  logic [5:0] mantissa;
  logic level_valid;
  logic [LOG_W-1:0] level;
  logic load;
  logic signed [DIFF_W-1:0] difference;

  assign flush = !rst_n || cfg.chan_rst;

  assign update = err.update;
  assign hold = err.hold;
  assign gain_error = err.gain_error;
  assign gain_shift = err.gain_shift;

  // Scale the gain error
  always_ff @(posedge clk) begin
    if (flush) begin
      term_valid <= 1'b0;
      term_hold  <= 1'b0;
    end else begin
      term_valid <= update;
      term_hold  <= hold;
    end
    term <= (TERM_W'(gain_error) <<< 4) >>> gain_shift;
  end

  assign apply = term_valid && est.same_sector && !est.start && !cfg.glb.gain_freeze;

  // Take the preamble magnitude to the log domain
  always_ff @(posedge clk) begin
    if (flush || est.start) begin
      log_valid <= 1'b0;
      level_valid <= 1'b0;
      load <= 1'b0;
    end else begin
      log_valid <= est.first;
      level_valid <= log_valid;
      load <= level_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [3:0] top;
    top = '0;
    for (int b = 0; b < 11; b++) if (est.magnitude[b]) top = 4'(b);
    log_zero <= est.magnitude == '0;
    exponent <= top;
    mantissa <= 6'((est.magnitude << (4'd10 - top)) >> 4);
  end

  always_ff @(posedge clk) begin
    level <= log_zero ? '0 : EXPONENT_LOG[exponent] + LOG_W'(MANTISSA_LOG[mantissa]);
    difference <= DIFF_W'(cfg.bank[est.sector_bank].gain.acq_level) - DIFF_W'(level) + DIFF_W'(4);
  end

  // Update the gain accumulator
  always_ff @(posedge clk) begin
    if (flush) begin
      accumulator <= GA_W'(GAIN_CODE_NOMINAL) << 12;
    end else if (!cfg.glb.gain_freeze) begin
      if (est.start) begin
        if (!est.start_frozen)
          accumulator <= GA_W'(cfg.bank[est.start_bank].gain.gain_default) << 12;
      end else if (load) begin
        logic signed [DIFF_W-1:0] current;
        logic signed [DIFF_W-1:0] code;
        current = DIFF_W'(accumulator[GA_W-1-:GAIN_CODE_W]);
        code = current + (difference >>> 3);
        accumulator <= code < 0 ? '0
            : code > DIFF_W'(2 ** GAIN_CODE_W - 1) ? GA_W'(2 ** GAIN_CODE_W - 1) << 12
            : GA_W'(code) << 12;
      end else if (apply) begin
        logic signed [TERM_W-1:0] next;
        next = TERM_W'(accumulator) - term;
        accumulator <= next < 0 ? '0 : next > TERM_W'(2 ** GA_W - 1) ? GA_W'(2 ** GA_W - 1)
            : GA_W'(next);
      end
    end
  end

  assign gain_code = accumulator[GA_W-1-:GAIN_CODE_W];

endmodule
