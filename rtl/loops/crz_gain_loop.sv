// VGA gain loop

module crz_gain_loop
  import crz_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           crz_cfg_if.unit                        cfg,
           crz_acq_est_if.gain                    est,
           crz_loop_err_if.gain                   err,
    input  logic                                  sample_valid,
    input  logic                                  next_bank,
    input  crz_retry_e                            next_retry,
    output logic                [GAIN_CODE_W-1:0] gain_code
);

  localparam int unsigned GA_W = GAIN_CODE_W + 12;
  localparam int unsigned TERM_W = GAIN_ERROR_W + 6;

  logic flush;

  logic update;
  logic hold;
  logic signed [GAIN_ERROR_W-1:0] gain_error;
  logic [3:0] gain_shift;

  logic [GA_W-1:0] accumulator;
  logic [GAIN_CODE_W-1:0] held_code;
  logic signed [TERM_W-1:0] term;
  logic term_valid;
  logic term_hold;
  logic apply;

  logic between;
  logic start_bank;
  crz_retry_e start_retry;
  logic [GAIN_CODE_W-1:0] start_code;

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

  // Pick the starting code of the coming sector, or of the sector that starts now
  assign between = !sample_valid || est.start;
  assign start_bank = est.start ? est.start_bank : next_bank;
  assign start_retry = est.start ? (est.start_frozen ? RETRY_FROZEN : RETRY_NORMAL) : next_retry;
  assign start_code = start_retry == RETRY_FROZEN ? held_code
      : cfg.bank[start_bank].gain.gain_default;

  // Update the gain accumulator
  always_ff @(posedge clk) begin
    if (flush) begin
      accumulator <= GA_W'(GAIN_CODE_NOMINAL) << 12;
    end else if (!cfg.glb.gain_freeze) begin
      if (between) begin
        accumulator <= GA_W'(start_code) << 12;
      end else if (est.gain_load) begin
        accumulator <= GA_W'(est.gain_value) << 12;
      end else if (apply) begin
        logic signed [TERM_W-1:0] next;
        next = TERM_W'(accumulator) - term;
        accumulator <= next < 0 ? '0 : next > TERM_W'(2 ** GA_W - 1) ? GA_W'(2 ** GA_W - 1)
            : GA_W'(next);
      end
    end
  end

  // Keep the code of the last gate clock for a frozen-loops retry
  always_ff @(posedge clk) begin
    if (flush) begin
      held_code <= GAIN_CODE_W'(GAIN_CODE_NOMINAL);
    end else if (sample_valid) begin
      held_code <= gain_code;
    end
  end

  assign gain_code = accumulator[GA_W-1-:GAIN_CODE_W];
  assign est.gain_now = gain_code;

endmodule
