// FDTS vote proof harness

module crz_fdts_vote_formal (
    input logic                 clk,
    input logic [3:0][7:0][7:0] metric
);

  logic [3:0][15:0] wins;
  logic [3:0] hypothesis;
  logic [3:0] expected;

  // Feed the vote the pairwise comparisons of eight free metrics, strict behind x(d-1) = 0
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      logic signed [7:0] best_one;
      logic signed [7:0] best_zero;
      for (int plane = 0; plane < 16; plane++) begin
        if (h[1]) wins[h][plane] = $signed(metric[h][4+plane/4]) >= $signed(metric[h][plane%4]);
        else wins[h][plane] = $signed(metric[h][4+plane/4]) > $signed(metric[h][plane%4]);
      end
      best_one  = $signed(metric[h][4]);
      best_zero = $signed(metric[h][0]);
      for (int p = 1; p < 4; p++) begin
        if ($signed(metric[h][4+p]) > best_one) best_one = $signed(metric[h][4+p]);
        if ($signed(metric[h][p]) > best_zero) best_zero = $signed(metric[h][p]);
      end
      expected[h] = (best_one == best_zero) ? h[1] : best_one > best_zero;
    end
  end

  crz_fdts_vote u_vote (
      .wins      (wins),
      .hypothesis(hypothesis)
  );

  // The OR of ANDs is the maximum-metric decision with ties to the previous bit
  always @(posedge clk) begin
    assert (hypothesis == expected);
  end

endmodule
