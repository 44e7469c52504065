// Noise-predictive branch metrics

module crz_sd_bmu
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned SLICES = NP_PATTERNS
) (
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

  // Carry the tag, erasures and a-priori values through the slice stages
  crz_sd_tag_t                  tag3;
  crz_sd_tag_t                  tag4;
  crz_sd_tag_t                  tag5;
  crz_sd_tag_t                  tag6;
  crz_sd_tag_t                  tag7;
  logic        [1:0]            erase3;
  logic        [1:0]            erase4;
  logic        [1:0]            erase5;
  logic        [1:0]            erase6;
  logic        [1:0][LLR_W-1:0] apriori3;
  logic        [1:0][LLR_W-1:0] apriori4;
  logic        [1:0][LLR_W-1:0] apriori5;
  logic        [1:0][LLR_W-1:0] apriori6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag3.valid <= 1'b0;
      tag4.valid <= 1'b0;
      tag5.valid <= 1'b0;
      tag6.valid <= 1'b0;
      tag7.valid <= 1'b0;
    end else begin
      tag3.valid <= tag2.valid;
      tag4.valid <= tag3.valid;
      tag5.valid <= tag4.valid;
      tag6.valid <= tag5.valid;
      tag7.valid <= tag6.valid;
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
    tag4.start       <= tag3.start;
    tag4.finish      <= tag3.finish;
    tag4.first_win   <= tag3.first_win;
    tag4.last_win    <= tag3.last_win;
    tag4.half        <= tag3.half;
    tag4.step        <= tag3.step;
    tag4.shift       <= tag3.shift;
    tag4.out_erase   <= tag3.out_erase;
    tag4.out_apriori <= tag3.out_apriori;
    tag5.start       <= tag4.start;
    tag5.finish      <= tag4.finish;
    tag5.first_win   <= tag4.first_win;
    tag5.last_win    <= tag4.last_win;
    tag5.half        <= tag4.half;
    tag5.step        <= tag4.step;
    tag5.shift       <= tag4.shift;
    tag5.out_erase   <= tag4.out_erase;
    tag5.out_apriori <= tag4.out_apriori;
    tag6.start       <= tag5.start;
    tag6.finish      <= tag5.finish;
    tag6.first_win   <= tag5.first_win;
    tag6.last_win    <= tag5.last_win;
    tag6.half        <= tag5.half;
    tag6.step        <= tag5.step;
    tag6.shift       <= tag5.shift;
    tag6.out_erase   <= tag5.out_erase;
    tag6.out_apriori <= tag5.out_apriori;
    tag7.start       <= tag6.start;
    tag7.finish      <= tag6.finish;
    tag7.first_win   <= tag6.first_win;
    tag7.last_win    <= tag6.last_win;
    tag7.half        <= tag6.half;
    tag7.step        <= tag6.step;
    tag7.shift       <= tag6.shift;
    tag7.out_erase   <= tag6.out_erase;
    tag7.out_apriori <= tag6.out_apriori;
    erase3           <= erase2;
    erase4           <= erase3;
    erase5           <= erase4;
    erase6           <= erase5;
    apriori3         <= apriori2;
    apriori4         <= apriori3;
    apriori5         <= apriori4;
    apriori6         <= apriori5;
  end

  // Work out the a-priori and known-bit costs of each code bit
  logic [1:0][BM_W-1:0] cost_one;
  logic [1:0][BM_W-1:0] cost_zero;
  logic [1:0]           known_code;
  logic [1:0]           pinned;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      int                      pos;
      logic signed [LLR_W-1:0] apriori;
      logic                    in_warmup;
      logic                    in_postamble;
      pos = 2 * int'(tag6.step) + b;
      apriori = apriori6[b];
      if (apriori == -32) begin
        apriori = -31;
      end
      cost_one[b]  = apriori[LLR_W-1] ? '0 : BM_W'(apriori) << tag6.shift;
      cost_zero[b] = apriori[LLR_W-1] ? BM_W'(-apriori) << tag6.shift : '0;
      in_warmup    = tag6.first_win && pos < WIN_WARMUP;
      in_postamble = tag6.last_win && pos >= POSTAMBLE_START;
      known_code[b] = pos[0];
      if (in_warmup) begin
        known_code[b] = MARK_B_TAIL_CODE[WIN_WARMUP-1-pos];
      end
      pinned[b] = in_warmup || in_postamble;
    end
  end

  // Branch slices, one per predictor pattern
  logic [1:0][BRANCHES-1:0][BM_W-1:0] bm7;

  for (genvar p = 0; p < NP_PATTERNS; p++) begin : g_slice
    if (p < SLICES) begin : g_on
      localparam logic [2:0] PATTERN = 3'(p);

      logic [1:0][               1:0][ERR_W-1:0] near_err;
      logic [1:0][SLICE_BRANCHES-1:0][ERR_W-1:0] far_err;
      logic [1:0][         ERR_W-1:0]            own_err;
      logic [1:0][          BM_W-1:0]            cost;
      logic [1:0]                                known;
      logic [1:0][SLICE_BRANCHES-1:0][ BM_W-1:0] bm;

      // Pick the errors of the pattern's branches and the costs of its bits
      always_comb begin
        for (int b = 0; b < 2; b++) begin
          logic code;
          for (int u = 0; u < 2; u++) begin
            near_err[b][u] = err_masked2[1+b][(2*p+u)%PATTERNS];
          end
          for (int k = 0; k < SLICE_BRANCHES; k++) begin
            far_err[b][k] = err_masked2[b][(SLICE_BRANCHES*p+k)%PATTERNS];
          end
          own_err[b] = err_own2[b][p];
          code = PATTERN[2] ^ PATTERN[1];
          cost[b] = code ? cost_one[b] : cost_zero[b];
          known[b] = pinned[b] && code != known_code[b];
        end
      end

      crz_sd_bmu_slice u_slice (
          .clk        (clk),
          .np         (np1[p]),
          .load_taps  (tag1.valid && tag1.start),
          .load_weight(tag4.valid && tag4.start),
          .load_bias  (tag5.valid && tag5.start),
          .near_err   (near_err),
          .far_err    (far_err),
          .own_err    (own_err),
          .erase      (erase6),
          .cost       (cost),
          .known      (known),
          .bm         (bm)
      );

      always_comb begin
        for (int b = 0; b < 2; b++) begin
          for (int k = 0; k < SLICE_BRANCHES; k++) begin
            bm7[b][SLICE_BRANCHES*p+k] = bm[b][k];
          end
        end
      end
    end else begin : g_off
      always_comb begin
        for (int b = 0; b < 2; b++) begin
          for (int k = 0; k < SLICE_BRANCHES; k++) begin
            bm7[b][SLICE_BRANCHES*p+k] = '0;
          end
        end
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
