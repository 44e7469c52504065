// VGA gain loop

module crz_gain_loop
  import crz_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           crz_cfg_if.unit                        cfg,
           crz_acq_est_if.gain                    est,
           crz_loop_err_if.gain                   err,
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
  logic signed [TERM_W-1:0] term;
  logic term_valid;
  logic term_hold;
  logic apply;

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

  // Update the gain accumulator
  always_ff @(posedge clk) begin
    if (flush) begin
      accumulator <= GA_W'(GAIN_CODE_NOMINAL) << 12;
    end else if (!cfg.glb.gain_freeze && !est.start) begin
      if (est.gain_load) begin
        accumulator <= GA_W'(est.gain_value) << 12;
      end else if (apply) begin
        logic signed [TERM_W-1:0] next;
        next = TERM_W'(accumulator) - term;
        accumulator <= next < 0 ? '0 : next > TERM_W'(2 ** GA_W - 1) ? GA_W'(2 ** GA_W - 1)
            : GA_W'(next);
      end
    end
  end

  assign gain_code = accumulator[GA_W-1-:GAIN_CODE_W];
  assign est.gain_now = gain_code;

endmodule
