// Thermal-asperity and dropout flags

module crz_fe_defect
  import crz_pkg::*;
#(
    parameter int unsigned LANES   = 8,
    // Clocks from the input to the registered flags
    parameter int unsigned LATENCY = 9
) (
    input  logic                        clk,
    input  logic                        valid_in,
    input  logic [LANES-1:0][ADC_W-1:0] sample_in,
    input  logic [      7:0]            ta_threshold,
    input  logic [      7:0]            dropout_threshold,
    input  logic [      4:0]            dropout_length,
    input  logic [      4:0]            guard_bits,
    output logic [LANES-1:0]            ta_flag,
    output logic [LANES-1:0]            dropout_flag,
    output logic [LANES-1:0]            raw_hit
);

  localparam int unsigned TA_SPAN = 8;
  localparam int unsigned GUARD_MAX = 16;
  localparam int unsigned RUN_MAX = 31;
  localparam int unsigned LOOK_AHEAD = RUN_MAX + GUARD_MAX;
  localparam int unsigned SAMPLE_HISTORY = (TA_SPAN - 1 + LANES - 1) / LANES;
  localparam int unsigned LOW_HISTORY = (RUN_MAX + LANES - 1) / LANES;
  // Hit clocks kept for the widening window, newest first
  localparam int unsigned AHEAD_CLOCKS = (LANES - 1 + LOOK_AHEAD) / LANES;
  localparam int unsigned BEHIND_CLOCKS = (GUARD_MAX + LANES - 1) / LANES;
  localparam int unsigned HIT_CLOCKS = AHEAD_CLOCKS + BEHIND_CLOCKS + 1;
  localparam int unsigned PARAM_DELAY = LATENCY - 1;
  localparam int unsigned SUM_W = ADC_W + 4;

  logic [LANES-1:0][ADC_W-1:0] sample_r[SAMPLE_HISTORY+1];
  logic valid_r;
  logic [7:0] ta_threshold_r;
  logic [7:0] dropout_threshold_r;
  logic [4:0] dropout_length_r;
  logic [4:0] guard_pipe[PARAM_DELAY];
  logic [4:0] length_pipe[PARAM_DELAY];
  logic [LANES-1:0] low_r[LOW_HISTORY];
  logic [LANES-1:0] low_now;
  logic [LANES-1:0] ta_hit;
  logic [LANES-1:0] dropout_hit;
  logic [LANES-1:0] ta_hits[HIT_CLOCKS];
  logic [LANES-1:0] dropout_hits[HIT_CLOCKS];
  logic [4:0] guard;
  logic [4:0] run_length;

  // Register the samples and keep enough history for the sums
  always_ff @(posedge clk) begin
    sample_r[0] <= valid_in ? sample_in : '0;
    for (int n = 1; n <= SAMPLE_HISTORY; n++) sample_r[n] <= sample_r[n-1];
    valid_r <= valid_in;
    ta_threshold_r <= ta_threshold;
    dropout_threshold_r <= dropout_threshold;
    dropout_length_r <= dropout_length;
  end

  // Return the sample at lane offset o of the registered clock
  function automatic logic signed [ADC_W-1:0] sample_at(int o);
    int back;
    back = (o >= 0) ? 0 : (-o + int'(LANES) - 1) / int'(LANES);
    return $signed(sample_r[back][o+back*int'(LANES)]);
  endfunction

  // Mark low samples and baseline jumps
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-1:0] half;
      logic [SUM_W-1:0] magnitude;
      logic [ADC_W:0] level;
      sum = '0;
      for (int j = 0; j < TA_SPAN; j++) sum += SUM_W'(sample_at(i - j));
      half = sum >>> 1;
      magnitude = half[SUM_W-1] ? SUM_W'(-half) : SUM_W'(half);
      level = sample_at(i) < 0 ? (ADC_W + 1)'(-sample_at(i)) : (ADC_W + 1)'(sample_at(i));
      low_now[i] = valid_r && ({1'b0, level} < dropout_threshold_r);
      ta_hit[i] = valid_r && (magnitude > SUM_W'(ta_threshold_r));
    end
  end

  // Find runs of more than dropout_length low samples
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      dropout_hit[i] = 1'b1;
      for (int j = 0; j <= RUN_MAX; j++) begin
        logic low;
        int   o;
        int   back;
        o = i - j;
        back = (o >= 0) ? 0 : (-o + int'(LANES) - 1) / int'(LANES);
        low = (back == 0) ? low_now[o] : low_r[back-1][o+back*int'(LANES)];
        if (j <= int'(dropout_length_r)) dropout_hit[i] &= low;
      end
    end
  end

  always_ff @(posedge clk) begin
    low_r[0] <= low_now;
    for (int n = 1; n < LOW_HISTORY; n++) low_r[n] <= low_r[n-1];
    ta_hits[0] <= ta_hit;
    dropout_hits[0] <= dropout_hit;
    for (int n = 1; n < HIT_CLOCKS; n++) begin
      ta_hits[n] <= ta_hits[n-1];
      dropout_hits[n] <= dropout_hits[n-1];
    end
  end

  // Give the loop acquisition the hits before widening, two clocks after their samples
  assign raw_hit = ta_hits[0] | dropout_hits[0];

  // Delay the widening parameters to the clock being flagged
  always_ff @(posedge clk) begin
    guard_pipe[0]  <= guard_bits;
    length_pipe[0] <= dropout_length;
    for (int n = 1; n < PARAM_DELAY; n++) begin
      guard_pipe[n]  <= guard_pipe[n-1];
      length_pipe[n] <= length_pipe[n-1];
    end
  end

  assign guard = (guard_pipe[PARAM_DELAY-1] > 5'(GUARD_MAX)) ? 5'(GUARD_MAX)
      : guard_pipe[PARAM_DELAY-1];
  assign run_length = length_pipe[PARAM_DELAY-1];

  // Widen every hit by its detection span and the guard bands
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic ta_any;
      logic dropout_any;
      ta_any = 1'b0;
      dropout_any = 1'b0;
      for (int d = -int'(GUARD_MAX); d <= int'(LOOK_AHEAD); d++) begin
        int o;
        int ahead;
        logic [$clog2(HIT_CLOCKS)-1:0] stage;
        o = i + d;
        ahead = (o >= 0) ? o / int'(LANES) : -((-o + int'(LANES) - 1) / int'(LANES));
        stage = $clog2(HIT_CLOCKS)'(int'(AHEAD_CLOCKS) - ahead);
        if (d >= -int'(guard) && d <= int'(guard) + int'(TA_SPAN) - 1) begin
          ta_any |= ta_hits[stage][o-ahead*int'(LANES)];
        end
        if (d >= -int'(guard) && d <= int'(guard) + int'(run_length)) begin
          dropout_any |= dropout_hits[stage][o-ahead*int'(LANES)];
        end
      end
      ta_flag[i] <= ta_any;
      dropout_flag[i] <= dropout_any;
    end
  end

endmodule
