// Parallel FIR equalizer

module crz_equalizer
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
           crz_cfg_if.unit                                 cfg,
           crz_sample_if.dst                               fe,
           crz_decision_if.dst                             dec,
           crz_sample_if.src                               eq,
    output logic               [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps
);

  localparam int unsigned PROD_W = EQ_TAP_W + FE_W;
  localparam int unsigned PART_W = PROD_W + 3;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned PRECURSORS = EQ_MAIN_TAP;
  localparam int unsigned POSTCURSORS = EQ_TAPS - 1 - EQ_MAIN_TAP;
  // Clocks of history the postcursor taps reach back into
  localparam int unsigned HISTORY = (POSTCURSORS + LANES - 1) / LANES;
  localparam int unsigned STAGES = HISTORY + 2;
  localparam int unsigned HALF = EQ_TAPS / 2;

  typedef logic signed [PROD_W-1:0] product_t;

  logic flush;
  logic start;
  logic load;
  logic [EQ_TAPS-1:0][EQ_TAP_W-1:0] factory_taps;
  logic [EQ_TAPS-1:0][EQ_TAP_W-1:0] tap_now;
  logic signed [FE_W-1:0] sample_in[LANES];

  // Stage 0 holds the newest clock, stage 1 the clock being filtered
  product_t product[STAGES][LANES][EQ_TAPS];
  logic signed [PART_W-1:0] part_early[LANES];
  logic signed [PART_W-1:0] part_late[LANES];
  logic signed [PART_W-1:0] part_early_r[LANES];
  logic signed [PART_W-1:0] part_late_r[LANES];
  logic [LANES-1:0][EQ_W-1:0] y_out;

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_out;
  logic [LANES-1:0] erase_s1;
  logic [LANES-1:0] erase_s2;
  logic [LANES-1:0] erase_s3;
  logic [LANES-1:0] erase_out;
  crz_tag_t tag_s1;
  crz_tag_t tag_s2;
  crz_tag_t tag_s3;
  crz_tag_t tag_out;

  assign flush = !rst_n || cfg.chan_rst;

  // Load the factory taps at each sector start unless the loops are frozen
  assign start = fe.valid && fe.tag.start;
  assign load = start && fe.tag.retry != RETRY_FROZEN;
  assign factory_taps = cfg.bank[fe.tag.bank].eq.taps;
  assign tap_now = load ? factory_taps : taps;

  crz_eq_lms #(
      .LANES(LANES)
  ) u_lms (
      .clk         (clk),
      .flush       (flush),
      .cfg         (cfg),
      .fe          (fe),
      .dec         (dec),
      .start       (start),
      .load        (load),
      .factory_taps(factory_taps),
      .taps        (taps)
  );

  // Zero samples outside the gate
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      sample_in[i] = fe.valid ? $signed(fe.data[i]) : '0;
    end
  end

  // Multiply each arriving sample by every tap
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      for (int j = 0; j < EQ_TAPS; j++) begin
        product_t wide_sample;
        product_t wide_tap;
        wide_sample = PROD_W'(sample_in[i]);
        wide_tap = PROD_W'($signed(tap_now[j]));
        product[0][i][j] <= wide_sample * wide_tap;
      end
    end
    for (int s = 1; s < STAGES; s++) product[s] <= product[s-1];
  end

  // Sum the two halves of each lane's window
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    product_t term[EQ_TAPS];

    for (genvar j = 0; j < EQ_TAPS; j++) begin : g_tap
      localparam int Offset = lane + PRECURSORS - j;
      if (Offset >= int'(LANES)) begin : g_next
        assign term[j] = product[0][Offset-LANES][j];
      end else if (Offset >= 0) begin : g_this
        assign term[j] = product[1][Offset][j];
      end else begin : g_older
        localparam int Back = (-Offset + LANES - 1) / LANES;
        assign term[j] = product[1+Back][Offset+Back*LANES][j];
      end
    end

    always_comb begin
      part_early[lane] = '0;
      part_late[lane]  = '0;
      for (int j = 0; j < HALF; j++) begin
        part_early[lane] += PART_W'(term[j]);
        part_late[lane] += PART_W'(term[j+HALF]);
      end
    end
  end

  always_ff @(posedge clk) begin
    part_early_r <= part_early;
    part_late_r  <= part_late;
  end

  // Round half up and saturate to the output width
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [SUM_W-1:0] total;
      logic signed [SUM_W-1:0] scaled;
      total  = SUM_W'(part_early_r[i]) + SUM_W'(part_late_r[i]) + SUM_W'(1 << (EQ_TAP_FRAC - 1));
      scaled = total >>> EQ_TAP_FRAC;
      if (scaled > SUM_W'(2 ** (EQ_W - 1) - 1)) y_out[i] <= EQ_W'(2 ** (EQ_W - 1) - 1);
      else if (scaled < -SUM_W'(2 ** (EQ_W - 1))) y_out[i] <= EQ_W'(-(2 ** (EQ_W - 1)));
      else y_out[i] <= EQ_W'(scaled);
    end
  end

  // Carry valid, erasure and tag beside the samples
  always_ff @(posedge clk) begin
    if (flush) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
      valid_out <= 1'b0;
    end else begin
      valid_s1  <= fe.valid;
      valid_s2  <= valid_s1;
      valid_s3  <= valid_s2;
      valid_out <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    erase_s1  <= fe.erase & {LANES{fe.valid}};
    erase_s2  <= erase_s1;
    erase_s3  <= erase_s2;
    erase_out <= erase_s3;
    tag_s1    <= fe.tag;
    tag_s2    <= tag_s1;
    tag_s3    <= tag_s2;
    tag_out   <= tag_s3;
  end

  assign eq.valid = valid_out;
  assign eq.data  = y_out;
  assign eq.erase = erase_out;
  assign eq.tag   = tag_out;

endmodule
