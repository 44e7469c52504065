// Clock, interfaces and loop units shared by the loop benches

  logic clk = 1'b0;
  logic rst_n;
  int unsigned seed;

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(ADC_W)
  ) adc (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_if acq (.clk(clk));
  crz_acq_est_if est (.clk(clk));
  crz_loop_err_if err (.clk(clk));
  logic [LANES-1:0][ADC_W-1:0] next_data;
  logic [LANES-1:0] acq_flag;
  logic next_bank;
  crz_retry_e next_retry;
  logic [GAIN_CODE_W-1:0] gain_code;
  logic [PHASE_CODE_W-1:0] phase_code;
  logic signed [FREQ_W-1:0] freq;

  crz_loop_units #(
      .LANES(LANES)
  ) u_units (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .adc       (adc),
      .next_data (next_data),
      .acq_flag  (acq_flag),
      .dec       (dec),
      .acq       (acq),
      .est       (est),
      .err       (err),
      .next_bank (next_bank),
      .next_retry(next_retry),
      .gain_code (gain_code),
      .phase_code(phase_code),
      .freq      (freq)
  );
