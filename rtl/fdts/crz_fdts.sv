// FDTS/DF detector

module crz_fdts
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic               clk,
    input logic               rst_n,
          crz_cfg_if.unit     cfg,
          crz_sample_if.dst   eq,
          crz_decision_if.src dec
);

  localparam int unsigned PROD_W = 12;
  localparam int unsigned K_W = 14;
  localparam int unsigned SUM_W = PROD_W + 2;

  typedef logic [TARGET_TAPS-1:0][PROD_W-1:0] sample_products_t;

  logic flush;

  logic signed [EQ_W-1:0] sample_in[LANES];
  logic signed [PROD_W-1:0] tap_in[TARGET_TAPS];
  crz_target_t target_in;

  sample_products_t [LANES-1:0] product_s1;
  sample_products_t [LANES-1:0] product_s2;
  logic [LANES-1:0][EQ_W-1:0] sample_s1;
  logic [LANES-1:0][EQ_W-1:0] sample_s2;
  logic [LANES-1:0][EQ_W-1:0] sample_s3;
  logic [LANES-1:0] erase_s1;
  logic [LANES-1:0] erase_s2;
  logic [LANES-1:0] erase_s3;
  crz_tag_t tag_s1;
  crz_tag_t tag_s2;
  crz_tag_t tag_s3;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;

  logic [3:0][15:0][K_W-1:0] threshold;
  logic [7:0][7:0][K_W-1:0] level_threshold;
  logic [7:1][K_W-1:0] flat_threshold;
  logic [LANES-1:0][3:0] hypothesis;
  logic [LANES-1:0][3:0] hypothesis_s3;
  logic [LANES-1:0] decision;

  logic [3:0][SUM_W-1:0] level_sum_s2;
  logic [LANES+1:0][EQ_W-1:0] level_window;
  logic level;
  logic level_open;
  logic level_s3;

  logic [EQ_W-1:0] scan_threshold;
  logic scan_invert;
  logic scan_found;
  logic scan_level;
  logic next_found;
  logic scan_found_s2;
  logic scan_level_s2;
  logic start_open;
  logic start_here;
  logic open_before;
  logic found;
  logic found_level;
  logic use_level_s3;
  logic flat_s3;
  logic restart_s3;
  logic restart_out;

  logic valid_out;
  logic [LANES-1:0] x_out;
  logic [LANES-1:0][EQ_W-1:0] y_out;
  logic [LANES-1:0] erase_out;
  crz_tag_t tag_out;

  assign flush = !rst_n || cfg.chan_rst;

  // Zero samples outside the gate
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      sample_in[i] = eq.valid ? $signed(eq.data[i]) : '0;
    end
  end

  // Select this clock's target
  assign target_in = cfg.bank[eq.tag.bank].target;

  always_comb begin
    for (int m = 0; m < TARGET_TAPS; m++) begin
      tap_in[m] = PROD_W'($signed(target_in.g[m]));
    end
  end

  // Multiply each sample by the three taps
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      for (int m = 0; m < TARGET_TAPS; m++) begin
        logic signed [PROD_W-1:0] wide_sample;
        wide_sample = PROD_W'(sample_in[i]);
        product_s1[i][m] <= tap_in[m] * wide_sample;
      end
      sample_s1[i] <= sample_in[i];
    end
    erase_s1 <= eq.erase & {LANES{eq.valid}};
    tag_s1   <= eq.tag;
  end

  // Thresholds follow the target two clocks behind
  crz_fdts_const #(
      .K_W(K_W)
  ) u_const (
      .clk            (clk),
      .target         (target_in),
      .threshold      (threshold),
      .level_threshold(level_threshold),
      .flat_threshold (flat_threshold),
      .scan_threshold (scan_threshold),
      .scan_invert    (scan_invert)
  );

  // Hold one clock for the look-ahead samples
  always_ff @(posedge clk) begin
    product_s2 <= product_s1;
    sample_s2  <= sample_s1;
    erase_s2   <= erase_s1;
    tag_s2     <= tag_s1;
  end

  // Sum the products of samples 0 to 2 for the level test (every build has at least 3 lanes)
  always_ff @(posedge clk) begin
    level_sum_s2[0] <= SUM_W'($signed(product_s1[0][1])) + SUM_W'($signed(product_s1[0][2])) +
        SUM_W'($signed(product_s1[1][2]));
    level_sum_s2[1] <= SUM_W'($signed(product_s1[0][0])) + SUM_W'($signed(product_s1[1][1])) +
        SUM_W'($signed(product_s1[2][2]));
    level_sum_s2[2] <= SUM_W'($signed(product_s1[1][0])) + SUM_W'($signed(product_s1[2][1]));
    level_sum_s2[3] <= SUM_W'($signed(product_s1[2][0]));
  end

  // Evaluate the four feedback hypotheses per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [2:0][2:0][PROD_W-1:0] window;

    for (genvar t = 0; t < 3; t++) begin : g_window
      if (lane + t < LANES) begin : g_this_clock
        assign window[t] = product_s2[lane+t];
      end else begin : g_next_clock
        assign window[t] = product_s1[lane+t-LANES];
      end
    end

    crz_fdts_lane #(
        .PROD_W(PROD_W),
        .K_W   (K_W)
    ) u_lane (
        .product   (window),
        .threshold (threshold),
        .hypothesis(hypothesis[lane])
    );
  end

  // Choose the track level ahead of the clock from its first samples
  always_comb begin
    for (int i = 0; i < LANES; i++) level_window[i] = sample_s2[i];
    level_window[LANES]   = sample_s1[0];
    level_window[LANES+1] = sample_s1[1];
  end

  crz_fdts_level #(
      .LANES(LANES),
      .SUM_W(SUM_W),
      .K_W  (K_W)
  ) u_level (
      .sum           (level_sum_s2),
      .threshold     (level_threshold),
      .flat_threshold(flat_threshold),
      .window        (level_window),
      .level         (level),
      .open          (level_open)
  );

  // Scan each clock in stage 1 for its first sample at half the size of a first transition. The
  // open start needs the next clock's scan while it decides this one, a clock ahead of the chain.
  always_comb begin
    scan_found = 1'b0;
    scan_level = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      logic signed [EQ_W:0] sample;
      logic signed [EQ_W:0] bound;
      sample = (EQ_W + 1)'($signed(sample_s1[i]));
      bound  = $signed({1'b0, scan_threshold});
      if (!scan_found && (sample >= bound || sample <= -bound)) begin
        scan_level = sample[EQ_W] ^ scan_invert;
        scan_found = 1'b1;
      end
    end
  end

  // Ignore the next clock when it starts another sector
  assign next_found = scan_found && !(valid_s1 && tag_s1.start);

  always_ff @(posedge clk) begin
    scan_found_s2 <= scan_found;
    scan_level_s2 <= scan_level;
  end

  // Take the level from this clock's scan or the next one's while the start is open
  assign start_here = valid_s2 && tag_s2.start;
  assign open_before = start_here ? level_open : start_open;
  assign found = scan_found_s2 || next_found;
  assign found_level = scan_found_s2 ? scan_level_s2 : scan_level;

  always_ff @(posedge clk) begin
    if (flush) start_open <= 1'b0;
    else if (valid_s2) start_open <= open_before && !found;
  end

  always_ff @(posedge clk) begin
    hypothesis_s3 <= hypothesis;
    level_s3      <= open_before ? found_level : level;
    use_level_s3  <= valid_s2 && (tag_s2.start || open_before);
    flat_s3       <= valid_s2 && open_before && !found;
    restart_s3    <= valid_s2 && !tag_s2.start && open_before && found;
    sample_s3     <= sample_s2;
    erase_s3      <= erase_s2;
    tag_s3        <= tag_s2;
  end

  // Resolve the feedback across the lanes
  always_comb begin
    logic [1:0] history;
    history = use_level_s3 ? {2{level_s3}} : {x_out[LANES-1], x_out[LANES-2]};
    for (int i = 0; i < LANES; i++) begin
      decision[i] = hypothesis_s3[i][history];
      history = {decision[i], history[1]};
    end
  end

  // Pipeline valid bits
  always_ff @(posedge clk) begin
    if (flush) begin
      valid_s1    <= 1'b0;
      valid_s2    <= 1'b0;
      valid_s3    <= 1'b0;
      valid_out   <= 1'b0;
      x_out       <= '0;
      restart_out <= 1'b0;
    end else begin
      valid_s1    <= eq.valid;
      valid_s2    <= valid_s1;
      valid_s3    <= valid_s2;
      valid_out   <= valid_s3;
      x_out       <= (valid_s3 && !flat_s3) ? decision : '0;
      restart_out <= valid_s3 && restart_s3;
    end
  end

  // Register the aligned sample copies
  always_ff @(posedge clk) begin
    y_out     <= sample_s3;
    erase_out <= erase_s3;
    tag_out   <= tag_s3;
  end

  assign dec.valid   = valid_out;
  assign dec.x       = x_out;
  assign dec.y       = y_out;
  assign dec.erase   = erase_out;
  assign dec.tag     = tag_out;
  assign dec.restart = restart_out;

endmodule
