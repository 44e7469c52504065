// FDTS plane test proof harness

module crz_fdts_planes_formal
  import crz_pkg::*;
#(
    // 0 checks the thresholds, 1 the plane tests of one feedback pair
    parameter int unsigned CHECK   = 0,
    // Feedback pair whose plane tests are checked
    parameter int unsigned HISTORY = 0,
    // Products are drawn from this many bits and sign-extended
    parameter int unsigned FREE_W  = 12
) (
    input logic                               clk,
    // Tap products are free, which covers every sample value
    input logic        [2:0][2:0][FREE_W-1:0] free_product,
    input crz_target_t                        target,
    // Path energies for the plane check, any value the thresholds can carry
    input logic        [3:0][7:0][      10:0] free_energy
);

  localparam int unsigned PROD_W = 12;
  localparam int unsigned K_W = 14;
  localparam int unsigned METRIC_W = 20;

  logic [1:0] age;
  crz_target_t target_held;
  logic [3:0][15:0][K_W-1:0] threshold;
  logic [3:0][15:0][K_W-1:0] reference_threshold;
  logic [7:0][7:0][K_W-1:0] level_threshold;
  logic [7:0][7:0][K_W-1:0] reference_level_threshold;
  logic [7:1][K_W-1:0] flat_threshold;
  logic [7:1][K_W-1:0] reference_flat_threshold;
  logic [EQ_W-1:0] scan_threshold;
  logic [EQ_W-1:0] reference_scan_threshold;
  logic scan_invert;
  logic reference_scan_invert;
  logic scan_seen;
  logic [3:0][15:0] wins;
  logic [3:0][15:0] expected;
  logic signed [METRIC_W-1:0] energy[4][8];
  logic signed [METRIC_W-1:0] metric[4][8];
  logic [2:0][2:0][PROD_W-1:0] product;

  always_comb begin
    for (int t = 0; t < 3; t++) begin
      for (int m = 0; m < 3; m++) product[t][m] = PROD_W'($signed(free_product[t][m]));
    end
  end

  // Path energies and metrics straight from the path levels
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      for (int path = 0; path < 8; path++) begin
        logic a[5];
        logic signed [METRIC_W-1:0] correlation;
        a[0] = h[0];
        a[1] = h[1];
        a[2] = path[2];
        a[3] = path[1];
        a[4] = path[0];
        energy[h][path] = '0;
        correlation = '0;
        for (int t = 0; t < 3; t++) begin
          logic signed [ 5:0] level;
          logic signed [11:0] square;
          level = '0;
          for (int m = 0; m < 3; m++) begin
            logic signed [METRIC_W-1:0] tap_product;
            logic signed [5:0] tap;
            tap_product = METRIC_W'($signed(product[t][m]));
            tap = 6'($signed(target.g[m]));
            correlation = a[t+2-m] ? correlation + tap_product : correlation - tap_product;
            level = a[t+2-m] ? level + tap : level - tap;
          end
          square = 12'(level) * 12'(level);
          energy[h][path] = energy[h][path] + METRIC_W'(square);
        end
        // The plane check holds for any energies, so it takes them free
        if (CHECK == 1) energy[h][path] = METRIC_W'(free_energy[h][path]);
        // The metric drops the square of the samples, which every path shares
        metric[h][path] = (correlation <<< 1) - (energy[h][path] <<< 4);
      end
    end
  end

  // Reference thresholds and pairwise metric comparisons
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      for (int plane = 0; plane < 16; plane++) begin
        // A tie behind x(d-1) = 0 goes to 0, so that threshold is one higher
        reference_threshold[h][plane] =
            K_W'(((energy[h][4+plane/4] - energy[h][plane%4]) <<< 2) + METRIC_W'(h < 2));
        if (h[1]) expected[h][plane] = metric[h][4+plane/4] >= metric[h][plane%4];
        else expected[h][plane] = metric[h][4+plane/4] > metric[h][plane%4];
      end
    end
    for (int high = 0; high < 8; high++) begin
      for (int low = 0; low < 8; low++) begin
        reference_level_threshold[high][low] = K_W'((energy[3][high] - energy[0][low]) <<< 2);
      end
    end
    for (int change = 1; change < 8; change++) begin
      reference_flat_threshold[change] = K_W'((energy[3][7] - energy[3][7^change]) <<< 2);
    end
  end

  // Reference scan threshold, 16 times the magnitude of the first nonzero tap
  always_comb begin
    reference_scan_threshold = EQ_W'(1);
    reference_scan_invert = 1'b0;
    scan_seen = 1'b0;
    for (int m = 0; m < 3; m++) begin
      logic signed [5:0] tap;
      tap = 6'($signed(target.g[m]));
      if (!scan_seen && tap != 0) begin
        reference_scan_threshold = EQ_W'((tap < 0 ? -tap : tap) * 16);
        reference_scan_invert = tap < 0;
        scan_seen = 1'b1;
      end
    end
  end

  crz_fdts_const #(
      .K_W(K_W)
  ) u_const (
      .clk            (clk),
      .target         (target),
      .threshold      (threshold),
      .level_threshold(level_threshold),
      .flat_threshold (flat_threshold),
      .scan_threshold (scan_threshold),
      .scan_invert    (scan_invert)
  );

  crz_fdts_planes #(
      .PROD_W(PROD_W),
      .K_W   (K_W)
  ) u_planes (
      .product  (product),
      .threshold(reference_threshold),
      .wins     (wins)
  );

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
    if (CHECK == 0 && age >= 2'd2) assert (threshold == reference_threshold);
    if (CHECK == 0 && age >= 2'd2) assert (level_threshold == reference_level_threshold);
    if (CHECK == 0 && age >= 2'd2) assert (flat_threshold == reference_flat_threshold);
    if (CHECK == 0 && age >= 2'd1) assert (scan_threshold == reference_scan_threshold);
    if (CHECK == 0 && age >= 2'd1) assert (scan_invert == reference_scan_invert);
    if (CHECK == 1) assert (wins[HISTORY] == expected[HISTORY]);
  end

endmodule
