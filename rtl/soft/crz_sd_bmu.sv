// Noise-predictive branch metrics

module crz_sd_bmu
  import crz_pkg::*;
  import crz_sd_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  crz_sd_tag_t                                    in_tag,
    input  logic          [            1:0][     EQ_W-1:0] in_y,
    input  logic          [            1:0]                in_erase,
    input  logic          [            1:0][    LLR_W-1:0] in_apriori,
    input  crz_target_t                                    in_target,
    input  crz_np_entry_t [NP_PATTERNS-1:0]                in_np,
    output crz_sd_tag_t                                    out_tag,
    output logic          [      PATHS-1:0][STEP_BM_W-1:0] out_bm
);

  localparam int unsigned PATTERNS = NP_PATTERNS;

  // Stage 1: samples of the step and the step before
  crz_sd_tag_t                       tag1;
  logic signed [EQ_W-1:0]            y1         [2];
  logic        [     1:0]            erase1;
  logic        [     1:0][LLR_W-1:0] apriori1;
  logic signed [EQ_W-1:0]            prev_y     [2];
  logic        [     1:0]            prev_erase;
  crz_target_t                       target1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag1.valid <= 1'b0;
    end else begin
      tag1.valid <= in_tag.valid;
    end
    tag1.start       <= in_tag.start;
    tag1.finish      <= in_tag.finish;
    tag1.first_win   <= in_tag.first_win;
    tag1.last_win    <= in_tag.last_win;
    tag1.half        <= in_tag.half;
    tag1.step        <= in_tag.step;
    tag1.shift       <= in_tag.shift;
    tag1.out_erase   <= in_tag.out_erase;
    tag1.out_apriori <= in_tag.out_apriori;
    if (in_tag.valid) begin
      prev_y     <= y1;
      prev_erase <= erase1;
      y1[0]      <= in_y[0];
      y1[1]      <= in_y[1];
      erase1     <= in_erase;
      apriori1   <= in_apriori;
    end
    if (in_tag.valid && in_tag.start) begin
      target1 <= in_target;
    end
  end

  // Hold the predictor table of the window
  crz_np_entry_t [NP_PATTERNS-1:0] np1;

  always_ff @(posedge clk) begin
    if (in_tag.valid && in_tag.start) begin
      np1 <= in_np;
    end
  end

  // Build the noiseless levels
  logic signed [ERR_W-1:0] level[PATTERNS];

  always_comb begin
    for (int p = 0; p < PATTERNS; p++) begin
      logic signed [ERR_W-1:0] sum;
      sum = '0;
      for (int i = 0; i < TARGET_TAPS; i++) begin
        logic signed [TARGET_W-1:0] g;
        g = target1.g[i];
        if (p[2-i]) begin
          sum = sum + ERR_W'(g);
        end else begin
          sum = sum - ERR_W'(g);
        end
      end
      level[p] = sum <<< TARGET_SHIFT;
    end
  end

  // Form the errors of the four positions 2n-2 .. 2n+1
  crz_sd_tag_t                        tag2;
  logic signed [ERR_W-1:0]            err_masked2[3][PATTERNS];
  logic signed [ERR_W-1:0]            err_own2   [2][PATTERNS];
  logic        [      1:0]            erase2;
  logic        [      1:0][LLR_W-1:0] apriori2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag2.valid <= 1'b0;
    end else begin
      tag2.valid <= tag1.valid;
    end
    tag2.start       <= tag1.start;
    tag2.finish      <= tag1.finish;
    tag2.first_win   <= tag1.first_win;
    tag2.last_win    <= tag1.last_win;
    tag2.half        <= tag1.half;
    tag2.step        <= tag1.step;
    tag2.shift       <= tag1.shift;
    tag2.out_erase   <= tag1.out_erase;
    tag2.out_apriori <= tag1.out_apriori;
    erase2           <= erase1;
    apriori2         <= apriori1;
    for (int p = 0; p < PATTERNS; p++) begin
      logic signed [ERR_W-1:0] e_old2, e_old1, e_cur0, e_cur1;
      e_old2 = ERR_W'(prev_y[0]) - level[p];
      e_old1 = ERR_W'(prev_y[1]) - level[p];
      e_cur0 = ERR_W'(y1[0]) - level[p];
      e_cur1 = ERR_W'(y1[1]) - level[p];
      err_masked2[0][p] <= (tag1.start || prev_erase[0]) ? '0 : e_old2;
      err_masked2[1][p] <= (tag1.start || prev_erase[1]) ? '0 : e_old1;
      err_masked2[2][p] <= erase1[0] ? '0 : e_cur0;
      err_own2[0][p]    <= e_cur0;
      err_own2[1][p]    <= e_cur1;
    end
  end

  // Copy the taps as the window reaches stage 2
  logic [NP_PATTERNS-1:0][NP_TAPS-1:0][NP_TAP_W-1:0] taps2;

  always_ff @(posedge clk) begin
    if (tag1.valid && tag1.start) begin
      for (int p = 0; p < NP_PATTERNS; p++) begin
        taps2[p] <= np1[p].taps;
      end
    end
  end

  // Multiply by the predictor taps
  crz_sd_tag_t                         tag3;
  logic signed [PROD_W-1:0]            prod_near3[2][BRANCHES/2];
  logic signed [PROD_W-1:0]            prod_far3 [2][  BRANCHES];
  logic signed [ ERR_W-1:0]            err_own3  [2][  PATTERNS];
  logic        [       1:0]            erase3;
  logic        [       1:0][LLR_W-1:0] apriori3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag3.valid <= 1'b0;
    end else begin
      tag3.valid <= tag2.valid;
    end
    tag3.start       <= tag2.start;
    tag3.finish      <= tag2.finish;
    tag3.first_win   <= tag2.first_win;
    tag3.last_win    <= tag2.last_win;
    tag3.half        <= tag2.half;
    tag3.step        <= tag2.step;
    tag3.shift       <= tag2.shift;
    tag3.out_erase   <= tag2.out_erase;
    tag3.out_apriori <= tag2.out_apriori;
    erase3           <= erase2;
    apriori3         <= apriori2;
    err_own3         <= err_own2;
    for (int b = 0; b < 2; b++) begin
      for (int u = 0; u < BRANCHES / 2; u++) begin
        logic signed [NP_TAP_W-1:0] tap;
        tap = taps2[u>>1][0];
        prod_near3[b][u] <= PROD_W'(tap) * PROD_W'(err_masked2[1+b][u&7]);
      end
      for (int br = 0; br < BRANCHES; br++) begin
        logic signed [NP_TAP_W-1:0] tap;
        tap = taps2[br>>2][1];
        prod_far3[b][br] <= PROD_W'(tap) * PROD_W'(err_masked2[b][br&7]);
      end
    end
  end

  // Whiten and limit the error
  crz_sd_tag_t                                tag4;
  logic        [1:0][BRANCHES-1:0][MAG_W-1:0] mag4;
  logic        [1:0]                          erase4;
  logic        [1:0][   LLR_W-1:0]            apriori4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag4.valid <= 1'b0;
    end else begin
      tag4.valid <= tag3.valid;
    end
    tag4.start       <= tag3.start;
    tag4.finish      <= tag3.finish;
    tag4.first_win   <= tag3.first_win;
    tag4.last_win    <= tag3.last_win;
    tag4.half        <= tag3.half;
    tag4.step        <= tag3.step;
    tag4.shift       <= tag3.shift;
    tag4.out_erase   <= tag3.out_erase;
    tag4.out_apriori <= tag3.out_apriori;
    erase4           <= erase3;
    apriori4         <= apriori3;
    for (int b = 0; b < 2; b++) begin
      for (int br = 0; br < BRANCHES; br++) begin
        logic signed [  PROD_W:0] sum;
        logic signed [PRED_W-1:0] pred;
        logic signed [PRED_W+1:0] white;
        logic        [PRED_W+1:0] size;
        sum   = (PROD_W + 1)'(prod_near3[b][br>>1]) + (PROD_W + 1)'(prod_far3[b][br]) + 19'sd64;
        pred  = PRED_W'(sum >>> NP_TAP_FRAC);
        white = (PRED_W + 2)'(err_own3[b][br>>2]) - (PRED_W + 2)'(pred);
        size  = white[PRED_W+1] ? -white : white;
        mag4[b][br] <= (size > (PRED_W + 2)'(MAG_CLAMP)) ? MAG_W'(MAG_CLAMP) : size[MAG_W-1:0];
      end
    end
  end

  // Square
  crz_sd_tag_t                               tag5;
  logic        [1:0][BRANCHES-1:0][SQ_W-1:0] square5;
  logic        [1:0]                         erase5;
  logic        [1:0][   LLR_W-1:0]           apriori5;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag5.valid <= 1'b0;
    end else begin
      tag5.valid <= tag4.valid;
    end
    tag5.start       <= tag4.start;
    tag5.finish      <= tag4.finish;
    tag5.first_win   <= tag4.first_win;
    tag5.last_win    <= tag4.last_win;
    tag5.half        <= tag4.half;
    tag5.step        <= tag4.step;
    tag5.shift       <= tag4.shift;
    tag5.out_erase   <= tag4.out_erase;
    tag5.out_apriori <= tag4.out_apriori;
    erase5           <= erase4;
    apriori5         <= apriori4;
    for (int b = 0; b < 2; b++) begin
      for (int br = 0; br < BRANCHES; br++) begin
        square5[b][br] <= SQ_W'(mag4[b][br]) * SQ_W'(mag4[b][br]);
      end
    end
  end

  // Copy the weights and biases as the window reaches stages 5 and 6
  logic [NP_PATTERNS-1:0][NP_WEIGHT_W-1:0] weight5;
  logic [NP_PATTERNS-1:0][  NP_BIAS_W-1:0] bias6;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NP_PATTERNS; p++) begin
      if (tag4.valid && tag4.start) begin
        weight5[p] <= np1[p].weight;
      end
      if (tag5.valid && tag5.start) begin
        bias6[p] <= np1[p].bias;
      end
    end
  end

  // Weight
  crz_sd_tag_t                                tag6;
  logic        [1:0][BRANCHES-1:0][WSQ_W-1:0] weighted6;
  logic        [1:0]                          erase6;
  logic        [1:0][   LLR_W-1:0]            apriori6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag6.valid <= 1'b0;
    end else begin
      tag6.valid <= tag5.valid;
    end
    tag6.start       <= tag5.start;
    tag6.finish      <= tag5.finish;
    tag6.first_win   <= tag5.first_win;
    tag6.last_win    <= tag5.last_win;
    tag6.half        <= tag5.half;
    tag6.step        <= tag5.step;
    tag6.shift       <= tag5.shift;
    tag6.out_erase   <= tag5.out_erase;
    tag6.out_apriori <= tag5.out_apriori;
    erase6           <= erase5;
    apriori6         <= apriori5;
    for (int b = 0; b < 2; b++) begin
      for (int br = 0; br < BRANCHES; br++) begin
        weighted6[b][br] <= WSQ_W'(square5[b][br]) * WSQ_W'(weight5[br>>2]);
      end
    end
  end

  // Add bias, a-priori cost and known-bit cost
  crz_sd_tag_t                               tag7;
  logic        [1:0][BRANCHES-1:0][BM_W-1:0] bm7;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag7.valid <= 1'b0;
    end else begin
      tag7.valid <= tag6.valid;
    end
    tag7.start       <= tag6.start;
    tag7.finish      <= tag6.finish;
    tag7.first_win   <= tag6.first_win;
    tag7.last_win    <= tag6.last_win;
    tag7.half        <= tag6.half;
    tag7.step        <= tag6.step;
    tag7.shift       <= tag6.shift;
    tag7.out_erase   <= tag6.out_erase;
    tag7.out_apriori <= tag6.out_apriori;
    for (int b = 0; b < 2; b++) begin
      int                      pos;
      logic signed [LLR_W-1:0] apriori;
      logic        [ BM_W-1:0] cost_one;
      logic        [ BM_W-1:0] cost_zero;
      logic                    known_nrz;
      logic                    known_code;
      pos = 2 * int'(tag6.step) + b;
      apriori = apriori6[b];
      if (apriori == -32) begin
        apriori = -31;
      end
      cost_one  = apriori[LLR_W-1] ? '0 : BM_W'(apriori) << tag6.shift;
      cost_zero = apriori[LLR_W-1] ? BM_W'(-apriori) << tag6.shift : '0;
      known_nrz = 1'b0;
      if (pos < WIN_WARMUP) begin
        known_nrz = MARK_B_TAIL_NRZ[WIN_WARMUP-1-pos];
      end
      known_code = pos[0];
      for (int br = 0; br < BRANCHES; br++) begin
        logic [              CH_W-1:0] channel;
        logic [              BM_W-1:0] metric;
        logic                          code;
        logic [WSQ_W-WEIGHT_SHIFT-1:0] scaled;
        scaled  = weighted6[b][br][WSQ_W-1:WEIGHT_SHIFT];
        channel = (scaled > (WSQ_W - WEIGHT_SHIFT)'(CH_CLAMP)) ? CH_W'(CH_CLAMP) : CH_W'(scaled);
        channel = channel + CH_W'(bias6[br>>2]);
        if (erase6[b]) begin
          channel = '0;
        end
        code   = br[4] ^ br[3];
        metric = BM_W'(channel) + (code ? cost_one : cost_zero);
        if (tag6.first_win && pos < WIN_WARMUP && br[4] != known_nrz) begin
          metric = BM_W'(KNOWN_COST);
        end
        if (tag6.last_win && pos >= POSTAMBLE_START && code != known_code) begin
          metric = BM_W'(KNOWN_COST);
        end
        bm7[b][br] <= metric;
      end
    end
  end

  // Sum the two bits of each radix-4 path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_tag.valid <= 1'b0;
    end else begin
      out_tag.valid <= tag7.valid;
    end
    out_tag.start       <= tag7.start;
    out_tag.finish      <= tag7.finish;
    out_tag.first_win   <= tag7.first_win;
    out_tag.last_win    <= tag7.last_win;
    out_tag.half        <= tag7.half;
    out_tag.step        <= tag7.step;
    out_tag.shift       <= tag7.shift;
    out_tag.out_erase   <= tag7.out_erase;
    out_tag.out_apriori <= tag7.out_apriori;
    for (int path = 0; path < PATHS; path++) begin
      out_bm[path] <= STEP_BM_W'(bm7[0][path&31]) + STEP_BM_W'(bm7[1][path>>1]);
    end
  end

endmodule
