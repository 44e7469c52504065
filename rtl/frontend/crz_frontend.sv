// Front-end conditioning and defect detection

module crz_frontend
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
           crz_cfg_if.unit                 cfg,
           crz_sample_if.dst               adc,
           crz_decision_if.dst             dec,
           crz_sample_if.src               fe,
    output logic                           ta_flag,
    output logic               [LANES-1:0] acq_flag,
    output crz_event_t                     events,
    output logic signed        [      7:0] dc_offset
);

  // Flags look 47 bits ahead, so the data waits for them
  localparam int unsigned LATENCY = 3 + (LANES + 46) / LANES;
  localparam int unsigned CONDITION_STAGES = 4;
  localparam int unsigned U_W = ADC_W + 4;
  localparam int unsigned SQUARE_W = 2 * U_W;
  localparam int unsigned PRODUCT_W = SQUARE_W + 8;
  localparam int unsigned ASYM_SHIFT = 14;

  logic flush;
  // The offset loop takes dc_shift from the bank of the dec stream instead
  /* verilator lint_off UNUSEDSIGNAL */
  crz_fe_param_t param_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][ADC_W-1:0] sample_in;

  logic signed [U_W-1:0] centred[LANES];
  logic signed [U_W-1:0] centred_s2[LANES];
  logic signed [U_W-1:0] centred_s3[LANES];
  logic [SQUARE_W-1:0] square_s2[LANES];
  logic signed [PRODUCT_W-1:0] product_s3[LANES];
  logic signed [7:0] coef_s1;
  logic signed [7:0] coef_s2;
  logic [LANES-1:0][FE_W-1:0] data_pipe[LATENCY-CONDITION_STAGES+1];

  logic valid_pipe[LATENCY];
  logic [LANES-1:0] erase_pipe[LATENCY];
  crz_tag_t tag_pipe[LATENCY];

  logic [LANES-1:0] raw_hit;
  logic [LANES-1:0] ta_raw;
  logic [LANES-1:0] dropout_raw;
  logic [LANES-1:0] ta_masked;
  logic [LANES-1:0] dropout_masked;
  logic ta_last;
  logic dropout_last;

  assign flush = !rst_n || cfg.chan_rst;
  assign param_in = cfg.bank[adc.tag.bank].fe;

  // Zero samples outside the gate
  always_comb begin
    for (int i = 0; i < LANES; i++) sample_in[i] = adc.valid ? ADC_W'(adc.data[i]) : '0;
  end

  // Remove the offset estimate in quarter steps
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      centred[i] <= (U_W'($signed(sample_in[i])) <<< FE_FRAC) - U_W'(dc_offset);
    end
    coef_s1 <= param_in.asym_coef;
  end

  // Square, scale by the asymmetry coefficient and subtract
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [SQUARE_W-1:0] wide;
      wide = SQUARE_W'(centred[i]);
      square_s2[i]  <= SQUARE_W'(wide * wide);
      centred_s2[i] <= centred[i];
    end
    coef_s2 <= coef_s1;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [PRODUCT_W-1:0] wide_square;
      logic signed [PRODUCT_W-1:0] wide_coef;
      wide_square = PRODUCT_W'(square_s2[i]);
      wide_coef   = PRODUCT_W'(coef_s2);
      product_s3[i] <= wide_square * wide_coef;
      centred_s3[i] <= centred_s2[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [PRODUCT_W-1:0] correction;
      logic signed [PRODUCT_W-1:0] value;
      correction = (product_s3[i] + PRODUCT_W'(1 << (ASYM_SHIFT - 1))) >>> ASYM_SHIFT;
      value = PRODUCT_W'(centred_s3[i]) - correction;
      if (value > PRODUCT_W'(2 ** (FE_W - 1) - 1)) data_pipe[0][i] <= FE_W'(2 ** (FE_W - 1) - 1);
      else if (value < -PRODUCT_W'(2 ** (FE_W - 1))) data_pipe[0][i] <= FE_W'(-(2 ** (FE_W - 1)));
      else data_pipe[0][i] <= FE_W'(value);
    end
    for (int n = 1; n <= LATENCY - CONDITION_STAGES; n++) data_pipe[n] <= data_pipe[n-1];
  end

  // Carry valid, erasure and tag to the flag stage
  always_ff @(posedge clk) begin
    if (flush) begin
      for (int n = 0; n < LATENCY; n++) valid_pipe[n] <= 1'b0;
    end else begin
      valid_pipe[0] <= adc.valid;
      for (int n = 1; n < LATENCY; n++) valid_pipe[n] <= valid_pipe[n-1];
    end
  end

  always_ff @(posedge clk) begin
    erase_pipe[0] <= adc.erase & {LANES{adc.valid}};
    tag_pipe[0]   <= adc.tag;
    for (int n = 1; n < LATENCY; n++) begin
      erase_pipe[n] <= erase_pipe[n-1];
      tag_pipe[n]   <= tag_pipe[n-1];
    end
  end

  // Detect defects on the raw samples
  crz_fe_defect #(
      .LANES  (LANES),
      .LATENCY(LATENCY)
  ) u_defect (
      .clk              (clk),
      .valid_in         (adc.valid),
      .sample_in        (sample_in),
      .ta_threshold     (param_in.ta_threshold),
      .dropout_threshold(param_in.dropout_threshold),
      .dropout_length   (param_in.dropout_length),
      .guard_bits       (param_in.guard_bits),
      .ta_flag          (ta_raw),
      .dropout_flag     (dropout_raw),
      .raw_hit          (raw_hit)
  );

  assign acq_flag = raw_hit | erase_pipe[1];

  assign ta_masked = ta_raw & {LANES{valid_pipe[LATENCY-1]}};
  assign dropout_masked = dropout_raw & {LANES{valid_pipe[LATENCY-1]}};

  // Remember the last lane for edge detection across clocks
  always_ff @(posedge clk) begin
    if (flush) begin
      ta_last <= 1'b0;
      dropout_last <= 1'b0;
    end else begin
      ta_last <= ta_masked[LANES-1];
      dropout_last <= dropout_masked[LANES-1];
    end
  end

  assign ta_flag = |ta_masked;

  always_comb begin
    events = '0;
    events.ta_event = |(ta_masked & ~{ta_masked[LANES-2:0], ta_last});
    events.dropout_event = |(dropout_masked & ~{dropout_masked[LANES-2:0], dropout_last});
  end

  // Track the offset from the decisions
  crz_fe_offset #(
      .LANES(LANES)
  ) u_offset (
      .clk      (clk),
      .flush    (flush),
      .cfg      (cfg),
      .dec      (dec),
      .dc_offset(dc_offset)
  );

  assign fe.valid = valid_pipe[LATENCY-1];
  assign fe.data = data_pipe[LATENCY-CONDITION_STAGES];
  assign fe.erase = (erase_pipe[LATENCY-1] | ta_raw | dropout_raw) & {LANES{valid_pipe[LATENCY-1]}};
  assign fe.tag = tag_pipe[LATENCY-1];

endmodule
