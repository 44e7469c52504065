// Estimator, error unit and both loops, as the loop benches connect them

module crz_loop_units
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
           crz_cfg_if                                      cfg,
           crz_sample_if                                   adc,
    input  logic                  [LANES-1:0][  ADC_W-1:0] next_data,
    input  logic                  [LANES-1:0]              acq_flag,
           crz_decision_if                                 dec,
           crz_acq_if                                      acq,
           crz_acq_est_if                                  est,
           crz_loop_err_if                                 err,
    input  logic                                           next_bank,
    input  crz_retry_e                                     next_retry,
    output logic                  [GAIN_CODE_W-1:0]        gain_code,
    output logic                  [PHASE_CODE_W-1:0]       phase_code,
    output logic signed           [FREQ_W-1:0]             freq
);

  crz_loop_acq #(
      .LANES(LANES)
  ) u_acq (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .adc      (adc),
      .next_data(next_data),
      .acq_flag (acq_flag),
      .dec      (dec),
      .est      (est)
  );

  crz_loop_error #(
      .LANES(LANES)
  ) u_error (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .dec  (dec),
      .acq  (acq),
      .est  (est),
      .err  (err)
  );

  crz_gain_loop u_gain (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .est         (est),
      .err         (err),
      .sample_valid(adc.valid),
      .next_bank   (next_bank),
      .next_retry  (next_retry),
      .gain_code   (gain_code)
  );

  crz_timing_loop #(
      .LANES(LANES)
  ) u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .est       (est),
      .err       (err),
      .phase_code(phase_code),
      .freq      (freq)
  );

endmodule
