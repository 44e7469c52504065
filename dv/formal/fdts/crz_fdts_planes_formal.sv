// FDTS plane test proof harness

module crz_fdts_planes_formal
  import crz_pkg::*;
(
    input logic                         clk,
    // Tap products are free, which covers every sample value
    input logic        [2:0][2:0][11:0] free_product,
    input crz_target_t                  target
);

  localparam int unsigned PROD_W = 12;
  localparam int unsigned K_W = 14;
  localparam int unsigned METRIC_W = 20;

  logic [1:0] age;
  crz_target_t target_held;
  logic [3:0][15:0][K_W-1:0] threshold;
  logic [3:0][15:0] wins;
  logic [3:0][15:0] expected;
  logic signed [METRIC_W-1:0] metric[4][8];

  crz_fdts_const #(
      .K_W(K_W)
  ) u_const (
      .clk      (clk),
      .target   (target),
      .threshold(threshold)
  );

  crz_fdts_planes #(
      .PROD_W(PROD_W),
      .K_W   (K_W)
  ) u_planes (
      .product  (free_product),
      .threshold(threshold),
      .wins     (wins)
  );

  // Path metrics without the common square of the samples, r s formed from the tap products
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      for (int path = 0; path < 8; path++) begin
        logic a[5];
        a[0] = h[0];
        a[1] = h[1];
        a[2] = path[2];
        a[3] = path[1];
        a[4] = path[0];
        metric[h][path] = '0;
        for (int t = 0; t < 3; t++) begin
          logic signed [METRIC_W-1:0] correlation;
          logic signed [5:0] level;
          logic signed [11:0] square;
          correlation = '0;
          level = '0;
          for (int m = 0; m < 3; m++) begin
            logic signed [METRIC_W-1:0] tap_product;
            logic signed [5:0] tap;
            tap_product = METRIC_W'($signed(free_product[t][m]));
            tap = 6'($signed(target.g[m]));
            correlation = a[t+2-m] ? correlation + tap_product : correlation - tap_product;
            level = a[t+2-m] ? level + tap : level - tap;
          end
          square = 12'(level) * 12'(level);
          metric[h][path] = metric[h][path] + (correlation <<< 1) - (METRIC_W'(square) <<< 4);
        end
      end
    end
  end

  // Each plane test is the comparison of its two path metrics
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      for (int plane = 0; plane < 16; plane++) begin
        expected[h][plane] = metric[h][4+plane/4] >= metric[h][plane%4];
      end
    end
  end

  // Hold the target while the thresholds settle
  initial age = 2'd0;
  always @(posedge clk) begin
    if (age != 2'd3) age <= age + 2'd1;
    target_held <= target;
  end

  always_comb begin
    if (age != 2'd0) assume (target == target_held);
  end

  always_comb begin
    if (age >= 2'd2) assert (wins == expected);
  end

endmodule
