// Branch metrics of one predictor pattern

module crz_sd_bmu_slice
  import crz_pkg::*;
  import crz_sd_pkg::*;
(
    input  logic                                               clk,
    input  crz_np_entry_t                                      np,
    input  logic                                               load_taps,
    input  logic                                               load_weight,
    input  logic                                               load_bias,
    input  logic          [1:0][               1:0][ERR_W-1:0] near_err,
    input  logic          [1:0][SLICE_BRANCHES-1:0][ERR_W-1:0] far_err,
    input  logic          [1:0][         ERR_W-1:0]            own_err,
    input  logic          [1:0]                                erase,
    input  logic          [1:0][          BM_W-1:0]            cost,
    input  logic          [1:0]                                known,
    output logic          [1:0][SLICE_BRANCHES-1:0][ BM_W-1:0] bm
);

  // Hold the predictor entry, each part as the window reaches its stage
  logic [    NP_TAPS-1:0][NP_TAP_W-1:0] taps;
  logic [NP_WEIGHT_W-1:0]               weight;
  logic [  NP_BIAS_W-1:0]               bias;

  always_ff @(posedge clk) begin
    if (load_taps) begin
      taps <= np.taps;
    end
    if (load_weight) begin
      weight <= np.weight;
    end
    if (load_bias) begin
      bias <= np.bias;
    end
  end

  // Multiply by the predictor taps
  logic signed [PROD_W-1:0] prod_near3[2] [             2];
  logic signed [PROD_W-1:0] prod_far3 [2] [SLICE_BRANCHES];
  logic signed [ ERR_W-1:0] own3      [2];

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      logic signed [NP_TAP_W-1:0] tap_near;
      logic signed [NP_TAP_W-1:0] tap_far;
      tap_near = taps[0];
      tap_far  = taps[1];
      for (int u = 0; u < 2; u++) begin
        logic signed [ERR_W-1:0] err;
        err = near_err[b][u];
        prod_near3[b][u] <= PROD_W'(tap_near) * PROD_W'(err);
      end
      for (int k = 0; k < SLICE_BRANCHES; k++) begin
        logic signed [ERR_W-1:0] err;
        err = far_err[b][k];
        prod_far3[b][k] <= PROD_W'(tap_far) * PROD_W'(err);
      end
      own3[b] <= own_err[b];
    end
  end

  // Whiten and limit the error
  logic [1:0][SLICE_BRANCHES-1:0][MAG_W-1:0] mag4;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < SLICE_BRANCHES; k++) begin
        logic signed [  PROD_W:0] sum;
        logic signed [PRED_W-1:0] pred;
        logic signed [PRED_W+1:0] white;
        logic        [PRED_W+1:0] size;
        sum   = (PROD_W + 1)'(prod_near3[b][k>>1]) + (PROD_W + 1)'(prod_far3[b][k]) + 19'sd64;
        pred  = PRED_W'(sum >>> NP_TAP_FRAC);
        white = (PRED_W + 2)'(own3[b]) - (PRED_W + 2)'(pred);
        size  = white[PRED_W+1] ? -white : white;
        mag4[b][k] <= (size > (PRED_W + 2)'(MAG_CLAMP)) ? MAG_W'(MAG_CLAMP) : size[MAG_W-1:0];
      end
    end
  end

  // Square
  logic [1:0][SLICE_BRANCHES-1:0][SQ_W-1:0] square5;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < SLICE_BRANCHES; k++) begin
        square5[b][k] <= SQ_W'(mag4[b][k]) * SQ_W'(mag4[b][k]);
      end
    end
  end

  // Weight
  logic [1:0][SLICE_BRANCHES-1:0][WSQ_W-1:0] weighted6;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < SLICE_BRANCHES; k++) begin
        weighted6[b][k] <= WSQ_W'(square5[b][k]) * WSQ_W'(weight);
      end
    end
  end

  // Add bias and bit costs
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < SLICE_BRANCHES; k++) begin
        logic [              CH_W-1:0] channel;
        logic [WSQ_W-WEIGHT_SHIFT-1:0] scaled;
        scaled  = weighted6[b][k][WSQ_W-1:WEIGHT_SHIFT];
        channel = (scaled > (WSQ_W - WEIGHT_SHIFT)'(CH_CLAMP)) ? CH_W'(CH_CLAMP) : CH_W'(scaled);
        channel = channel + CH_W'(bias);
        if (erase[b]) begin
          channel = '0;
        end
        bm[b][k] <= known[b] ? BM_W'(KNOWN_COST) : BM_W'(channel) + cost[b];
      end
    end
  end

endmodule
