// FDTS decision checker

module crz_fdts_checker
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              chan_rst,
    input crz_target_t                       target,
    input logic                              eq_valid,
    input logic        [LANES-1:0][EQ_W-1:0] eq_data,
    input logic                              dec_valid,
    input logic                              eq_start,
    input logic        [LANES-1:0]           dec_x,
    input logic                              dec_start,
    input logic                              dec_restart,
    // The unit's open-start flag, checked on every clock like the feedback decisions
    input logic                              unit_open
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned DIST_W = 21;

  logic flush;
  logic [LANES-1:0][EQ_W-1:0] sample_history[LATENCY];
  crz_target_t target_history[LATENCY];
  logic valid_history[LATENCY];
  logic start_history[LATENCY];
  logic [LANES-1:0] previous_x;
  logic [LANES-1:0] expected;
  logic expected_restart;
  logic expected_open;
  logic sign_level;
  logic [1:0] start_choice;
  logic open_before;
  logic scan_hit;
  logic scan_level;
  logic armed;
  logic open_q1;
  logic open_q2;
  logic flush_q1;
  logic flush_q2;

  // Squared distance of the first three samples from one path of five bits, oldest first
  function automatic logic [DIST_W-1:0] path_distance(input logic signed [EQ_W-1:0] r0,
                                                      input logic signed [EQ_W-1:0] r1,
                                                      input logic signed [EQ_W-1:0] r2,
                                                      input crz_target_t g,
                                                      input logic [4:0] path);
    logic signed [5:0] a[5];
    logic signed [5:0] level[3];
    logic signed [10:0] miss[3];
    logic [DIST_W-1:0] distance;
    logic signed [5:0] g0;
    logic signed [5:0] g1;
    logic signed [5:0] g2;
    g0 = 6'($signed(g.g[0]));
    g1 = 6'($signed(g.g[1]));
    g2 = 6'($signed(g.g[2]));
    for (int t = 0; t < 5; t++) a[t] = path[4-t] ? 6'sd1 : -6'sd1;
    for (int t = 0; t < 3; t++) level[t] = g0 * a[t+2] + g1 * a[t+1] + g2 * a[t];
    miss[0] = 11'(r0) - 11'(level[0]) * 11'sd16;
    miss[1] = 11'(r1) - 11'(level[1]) * 11'sd16;
    miss[2] = 11'(r2) - 11'(level[2]) * 11'sd16;
    distance = '0;
    for (int t = 0; t < 3; t++) begin
      logic signed [DIST_W-1:0] wide;
      wide = DIST_W'(miss[t]);
      distance = distance + DIST_W'(wide * wide);
    end
    return distance;
  endfunction

  // Decide one root bit by comparing all eight path metrics
  function automatic logic brute_force(input logic signed [EQ_W-1:0] r0,
                                       input logic signed [EQ_W-1:0] r1,
                                       input logic signed [EQ_W-1:0] r2, input crz_target_t g,
                                       input logic older, input logic oldest);
    logic [DIST_W-1:0] best_one;
    logic [DIST_W-1:0] best_zero;
    best_one = '1;
    best_zero = '1;
    for (int p = 0; p < 8; p++) begin
      logic [DIST_W-1:0] distance;
      distance = path_distance(r0, r1, r2, g, {oldest, older, 3'(p)});
      if (p[2]) begin
        if (distance < best_one) best_one = distance;
      end else begin
        if (distance < best_zero) best_zero = distance;
      end
    end
    if (best_one == best_zero) return older;
    return best_one < best_zero;
  endfunction

  // Choose the level ahead of a sector over the sixteen paths of its first three samples, as
  // {open, level}
  function automatic logic [1:0] brute_level(input logic signed [EQ_W-1:0] r0,
                                             input logic signed [EQ_W-1:0] r1,
                                             input logic signed [EQ_W-1:0] r2,
                                             input crz_target_t g, input logic first_sign,
                                             input logic all_zero);
    logic [DIST_W-1:0] best_high;
    logic [DIST_W-1:0] best_low;
    logic [DIST_W-1:0] distance_of[16];
    logic high_flat;
    logic low_flat;
    best_high = '1;
    best_low = '1;
    for (int p = 0; p < 16; p++) begin
      distance_of[p] = path_distance(r0, r1, r2, g, {p[3], 4'(p)});
      if (p[3]) begin
        if (distance_of[p] < best_high) best_high = distance_of[p];
      end else begin
        if (distance_of[p] < best_low) best_low = distance_of[p];
      end
    end
    high_flat = distance_of[15] == best_high;
    low_flat = distance_of[0] == best_low;
    if ((high_flat && low_flat) || all_zero) return 2'b10;
    if (best_high == best_low) return {1'b0, first_sign};
    return {1'b0, best_high < best_low};
  endfunction

  // Magnitude of the first nonzero tap times 16, or 1 for a zero target
  function automatic int scan_bound(input crz_target_t g);
    for (int m = 0; m < 3; m++) begin
      int tap;
      tap = int'($signed(g.g[m]));
      if (tap != 0) return 16 * (tap < 0 ? -tap : tap);
    end
    return 1;
  endfunction

  // Level told by a sample at the scan bound: the first change after a flat track at level L
  // reads -32 g a(L), with g the first nonzero tap
  function automatic logic scan_sign(input crz_target_t g, input int r);
    for (int m = 0; m < 3; m++) begin
      int tap;
      tap = int'($signed(g.g[m]));
      if (tap != 0) return (r < 0) != (tap < 0);
    end
    return r < 0;
  endfunction

  assign flush = !rst_n || chan_rst;

  // Keep the samples, targets and tags of the last four clocks
  always_ff @(posedge clk) begin
    sample_history[0] <= eq_valid ? eq_data : '0;
    target_history[0] <= target;
    valid_history[0]  <= eq_valid;
    start_history[0]  <= eq_start;
    for (int n = 1; n < LATENCY; n++) begin
      sample_history[n] <= sample_history[n-1];
      target_history[n] <= target_history[n-1];
      valid_history[n]  <= valid_history[n-1];
      start_history[n]  <= start_history[n-1];
    end
  end

  // Keep the unit's open flag before and after the clock being checked
  always_ff @(posedge clk) begin
    open_q1  <= unit_open;
    open_q2  <= open_q1;
    flush_q1 <= flush;
    flush_q2 <= flush_q1;
  end

  always_ff @(posedge clk) begin
    if (flush) previous_x <= '0;
    else previous_x <= dec_x;
  end

  // Take the sign of the first nonzero sample of the start window
  always_comb begin
    logic found;
    found = 1'b0;
    sign_level = 1'b0;
    for (int i = 0; i < LANES + 2; i++) begin
      logic signed [EQ_W-1:0] r;
      if (i < LANES) r = $signed(sample_history[LATENCY-1][i]);
      else r = $signed(sample_history[LATENCY-2][i-LANES]);
      if (!found && r != '0) begin
        sign_level = r > 0;
        found = 1'b1;
      end
    end
    start_choice = brute_level($signed(sample_history[LATENCY-1][0]),
                               $signed(sample_history[LATENCY-1][1]),
                               $signed(sample_history[LATENCY-1][2]),
                               target_history[LATENCY-1], sign_level, !found);
  end

  // Scan this clock and the next one of the same sector for the first transition
  always_comb begin
    int bound;
    bound = scan_bound(target_history[LATENCY-1]);
    scan_hit = 1'b0;
    scan_level = 1'b0;
    for (int k = 0; k < 2 * LANES; k++) begin
      int r;
      logic usable;
      if (k < LANES) begin
        r = int'($signed(sample_history[LATENCY-1][k]));
        usable = 1'b1;
      end else begin
        r = int'($signed(sample_history[LATENCY-2][k-LANES]));
        usable = !(valid_history[LATENCY-2] && start_history[LATENCY-2]);
      end
      if (!scan_hit && usable && (r >= bound || r <= -bound)) begin
        scan_hit = 1'b1;
        scan_level = scan_sign(target_history[LATENCY-1], r);
      end
    end
  end

  // Recompute every decision from the unit's own feedback
  always_comb begin
    logic [1:0] history;
    open_before = dec_start ? start_choice[1] : open_q2;
    expected_restart = 1'b0;
    expected_open = 1'b0;
    if (open_before && scan_hit) begin
      history = {2{scan_level}};
      expected_restart = !dec_start;
    end else if (open_before) begin
      history = 2'b00;
      expected_open = 1'b1;
    end else if (dec_valid && dec_start) begin
      history = {2{start_choice[0]}};
    end else begin
      history = {previous_x[LANES-1], previous_x[LANES-2]};
    end
    for (int i = 0; i < LANES; i++) begin
      logic signed [EQ_W-1:0] r[3];
      for (int t = 0; t < 3; t++) begin
        if (i + t < LANES) r[t] = $signed(sample_history[LATENCY-1][i+t]);
        else r[t] = $signed(sample_history[LATENCY-2][i+t-LANES]);
      end
      expected[i] =
          brute_force(r[0], r[1], r[2], target_history[LATENCY-1], history[1], history[0]);
      history = {dec_x[i], history[1]};
    end
    if (expected_open) expected = '0;
  end

  assign armed = dec_valid && !flush;

  // Decision equals the maximum-metric path
  assert property (@(posedge clk) !armed || dec_x == expected);

  // Restart and open flag follow the start rule
  assert property (@(posedge clk) !armed || dec_restart == expected_restart);
  assert property (@(posedge clk) !armed || open_q1 == expected_open);

  // Open flag clears on a flush and holds over clocks without samples. Both wait for rst_n, because
  // the delayed copies hold no value before the first clock of a reset.
  assert property (@(posedge clk) !rst_n || !flush_q1 || !unit_open);
  assert property (@(posedge clk) !rst_n || dec_valid || flush_q1 || flush_q2 || open_q1 == open_q2);

  // Outputs stay quiet between sectors
  assert property (@(posedge clk) flush || dec_valid || (dec_x == '0 && !dec_restart));

endmodule

`ifndef SYNTHESIS
bind crz_fdts crz_fdts_checker #(
    .LANES(LANES)
) u_fdts_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .chan_rst   (cfg.chan_rst),
    .target     (cfg.bank[eq.tag.bank].target),
    .eq_valid   (eq.valid),
    .eq_data    (eq.data),
    .eq_start   (eq.tag.start),
    .dec_valid  (dec.valid),
    .dec_x      (dec.x),
    .dec_start  (dec.tag.start),
    .dec_restart(dec.restart),
    .unit_open  (start_open)
);
`endif
