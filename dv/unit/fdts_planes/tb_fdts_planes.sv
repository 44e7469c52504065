// FDTS plane logic sweep over every target

module tb_fdts_planes
  import crz_pkg::*;
;

  localparam int unsigned PROD_W = 12;
  localparam int unsigned K_W = 14;
  localparam int unsigned SUM_W = 14;
  localparam int unsigned LANES = 8;
  localparam int unsigned SAMPLES_PER_TARGET = 48;

  logic clk = 1'b0;
  int unsigned seed;
  int unsigned errors;
  int unsigned checked;
  int unsigned ties;
  int unsigned level_checked;
  int unsigned level_ties;
  int unsigned flat_count;
  int unsigned open_count;
  logic [EQ_W-1:0] scan_threshold;
  logic scan_invert;
  crz_target_t target;
  logic [3:0][15:0][K_W-1:0] threshold;
  logic [7:0][7:0][K_W-1:0] level_threshold;
  logic [7:1][K_W-1:0] flat_threshold;
  logic [2:0][2:0][PROD_W-1:0] product;
  logic [3:0] hypothesis;
  logic [3:0][SUM_W-1:0] level_sum;
  logic [LANES+1:0][EQ_W-1:0] window;
  logic level;
  logic open;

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

  crz_fdts_level #(
      .LANES(LANES),
      .SUM_W(SUM_W),
      .K_W  (K_W)
  ) u_level (
      .sum           (level_sum),
      .threshold     (level_threshold),
      .flat_threshold(flat_threshold),
      .window        (window),
      .level         (level),
      .open          (open)
  );

  crz_fdts_lane #(
      .PROD_W(PROD_W),
      .K_W   (K_W)
  ) u_lane (
      .product   (product),
      .threshold (threshold),
      .hypothesis(hypothesis)
  );

  // Best metric on each side of the root, as path distances
  task automatic brute_force(int r[3], crz_target_t g, bit older, bit oldest, output bit decision,
                             output bit tie);
    longint best_one = 64'h7fffffffffff;
    longint best_zero = 64'h7fffffffffff;
    int a[5];
    a[0] = oldest ? 1 : -1;
    a[1] = older ? 1 : -1;
    for (int p = 0; p < 8; p++) begin
      longint distance = 0;
      a[2] = p[2] ? 1 : -1;
      a[3] = p[1] ? 1 : -1;
      a[4] = p[0] ? 1 : -1;
      for (int t = 0; t < 3; t++) begin
        int level = int'($signed(
            g.g[0]
        )) * a[t+2] + int'($signed(
            g.g[1]
        )) * a[t+1] + int'($signed(
            g.g[2]
        )) * a[t];
        distance += longint'(r[t] - 16 * level) * longint'(r[t] - 16 * level);
      end
      if (p[2] && distance < best_one) best_one = distance;
      if (!p[2] && distance < best_zero) best_zero = distance;
    end
    tie = best_one == best_zero;
    decision = tie ? older : best_one < best_zero;
  endtask

  // Choose the level ahead of a sector from the sixteen paths, then the sign of the window, or
  // leave it open
  task automatic brute_level(int r[3], crz_target_t g, output bit level, output bit tie,
                             output bit open);
    longint best[2];
    longint flat[2];
    int a[5];
    best = '{64'h7fffffffffff, 64'h7fffffffffff};
    for (int p = 0; p < 16; p++) begin
      longint distance = 0;
      a[0] = p[3] ? 1 : -1;
      a[1] = a[0];
      a[2] = p[2] ? 1 : -1;
      a[3] = p[1] ? 1 : -1;
      a[4] = p[0] ? 1 : -1;
      for (int t = 0; t < 3; t++) begin
        int level = 0;
        for (int m = 0; m < 3; m++) level += int'($signed(g.g[m])) * a[t+2-m];
        distance += longint'(r[t] - 16 * level) * longint'(r[t] - 16 * level);
      end
      if (p[2:0] == (p[3] ? 3'b111 : 3'b000)) flat[p[3]] = distance;
      if (distance < best[p[3]]) best[p[3]] = distance;
    end
    tie = best[1] == best[0];
    level = best[1] < best[0];
    open = 1'b1;
    for (int i = LANES + 1; i >= 0; i--) begin
      if (window[i] != '0) begin
        if (tie) level = !window[i][EQ_W-1];
        open = 1'b0;
      end
    end
    if (flat[1] == best[1] && flat[0] == best[0]) begin
      open = 1'b1;
      flat_count++;
    end
    if (open) open_count++;
  endtask

  // Compare the scan threshold and sign with the first nonzero tap
  task automatic check_scan();
    int first;
    int bound;
    first = 0;
    for (int m = 2; m >= 0; m--) if ($signed(target.g[m]) != 0) first = int'($signed(target.g[m]));
    bound = first == 0 ? 1 : 16 * (first < 0 ? -first : first);
    if (int'(scan_threshold) != bound || scan_invert != (first < 0)) begin
      if (errors < 10) begin
        $display("ERROR target %0d %0d %0d: scan threshold %0d invert %b, expected %0d %b",
                 $signed(target.g[0]), $signed(target.g[1]), $signed(target.g[2]),
                 scan_threshold, scan_invert, bound, first < 0);
      end
      errors++;
    end
  endtask

  // Apply one sample triple and compare all four hypotheses and the level
  task automatic check_samples(int r[3], bit quiet_window);
    int g[3];
    for (int m = 0; m < 3; m++) g[m] = int'($signed(target.g[m]));
    for (int t = 0; t < 3; t++) begin
      for (int m = 0; m < 3; m++) begin
        product[t][m] = PROD_W'(g[m] * r[t]);
      end
    end
    level_sum[0] = SUM_W'(g[1] * r[0] + g[2] * r[0] + g[2] * r[1]);
    level_sum[1] = SUM_W'(g[0] * r[0] + g[1] * r[1] + g[2] * r[2]);
    level_sum[2] = SUM_W'(g[0] * r[1] + g[1] * r[2]);
    level_sum[3] = SUM_W'(g[0] * r[2]);
    for (int i = 0; i < LANES + 2; i++) begin
      if (i < 3) window[i] = EQ_W'(r[i]);
      else if (quiet_window) window[i] = '0;
      else window[i] = $urandom_range(0, 3) == 0 ? EQ_W'($urandom) : '0;
    end
    #1;
    begin
      bit expected_level;
      bit expected_open;
      bit tie;
      brute_level(r, target, expected_level, tie, expected_open);
      level_checked++;
      if (tie) level_ties++;
      if (open !== expected_open || (!expected_open && level !== expected_level)) begin
        if (errors < 10) begin
          $display("ERROR target %0d %0d %0d samples %0d %0d %0d: level %b open %b, expected %b %b",
                   g[0], g[1], g[2], r[0], r[1], r[2], level, open, expected_level,
                   expected_open);
        end
        errors++;
      end
    end
    for (int h = 0; h < 4; h++) begin
      bit decision;
      bit tie;
      brute_force(r, target, h[1], h[0], decision, tie);
      checked++;
      if (tie) ties++;
      if (hypothesis[h] !== decision) begin
        if (errors < 10) begin
          $display("ERROR target %0d %0d %0d samples %0d %0d %0d history %0d: got %b, expected %b",
                   $signed(target.g[0]), $signed(target.g[1]), $signed(target.g[2]), r[0], r[1],
                   r[2], h, hypothesis[h], decision);
        end
        errors++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fdts_planes: seed %0d", seed);
    errors = 0;
    checked = 0;
    ties = 0;
    level_checked = 0;
    level_ties = 0;
    flat_count = 0;
    open_count = 0;

    // Sweep every signed 4-bit target
    for (int code = 0; code < 4096; code++) begin
      target = crz_target_t'(code);
      repeat (2) begin
        #1 clk = 1'b1;
        #1 clk = 1'b0;
      end
      check_scan();
      for (int n = 0; n < int'(SAMPLES_PER_TARGET); n++) begin
        int r[3];
        for (int t = 0; t < 3; t++) begin
          case ($urandom_range(
              0, 7
          ))
            0: r[t] = -128;
            1: r[t] = 127;
            2: r[t] = 16 * (int'($urandom_range(0, 14)) - 7);
            default: r[t] = int'($urandom_range(0, 255)) - 128;
          endcase
          if (n == 0) r[t] = 0;
        end
        check_samples(r, n == 0);
      end
      if (code % 1024 == 1023)
        $display("tb_fdts_planes: %0d targets, %0d checks", code + 1, checked);
    end

    $display("tb_fdts_planes: %0d checks, %0d ties, %0d errors", checked, ties, errors);
    $display("tb_fdts_planes: %0d level checks, %0d level ties, %0d flat windows, %0d open",
             level_checked, level_ties, flat_count, open_count);
    if (errors == 0 && checked == 4096 * SAMPLES_PER_TARGET * 4 && ties > 0 &&
        level_checked == 4096 * SAMPLES_PER_TARGET && level_ties > 0 && flat_count > 0 &&
        open_count > flat_count)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
