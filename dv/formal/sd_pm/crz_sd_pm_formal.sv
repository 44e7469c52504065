// Path-metric spread proof

module crz_sd_pm_formal
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned BRANCH_W = STEP_BM_W,
    parameter int unsigned STEP_MAX = 2 * BM_MAX,
    parameter int unsigned CHECK    = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             in_valid,
    input logic                             in_start,
    input logic [  PATHS-1:0][BRANCH_W-1:0] in_bm,
    input logic [STATE_W-1:0]               best
);

  localparam int unsigned SPREAD_LIMIT = 2 * STEP_MAX;
  localparam int unsigned GROUPS = SD_STATES / 4;
  localparam int unsigned LEMMAS = SD_STATES + GROUPS;

  logic [SD_STATES-1:0][METRIC_W-1:0] pm;
  logic [SD_STATES-1:0][         1:0] survivor;
  logic [    PATHS-1:0][METRIC_W-1:0] cand;
  logic                               primed;
  logic                               active;
  logic                               best_ok;
  logic                               spread_ok;
  logic [ METRIC_W-1:0]               floor_pm;
  logic [          1:0]               floor_group;
  logic [   LEMMAS-1:0]               lemma;
  logic [   LEMMAS-1:0]               lemma_held;

  crz_sd_acs #(
      .METRIC_W(METRIC_W),
      .BRANCH_W(BRANCH_W)
  ) u_acs (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_bm   (in_bm),
      .pm      (pm),
      .survivor(survivor),
      .cand    (cand)
  );

  // Start from reset, which needs a register with a known power-up value
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Limit each step metric to two branch metrics
  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      assume (in_bm[path] <= BRANCH_W'(STEP_MAX));
    end
  end

  // Track whether the metrics hold a window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed <= 1'b0;
    end else if (in_valid && in_start) begin
      primed <= 1'b1;
    end
  end

  assign active = !first_cycle && primed;

  // Find the best state
  always_comb begin
    best_ok = 1'b1;
    for (int j = 0; j < SD_STATES; j++) begin
      logic [METRIC_W-1:0] above;
      above = pm[j] - pm[best];
      if (above[METRIC_W-1]) begin
        best_ok = 1'b0;
      end
    end
  end

  // The best state is a free input rather than a compare tree, because the solvers stall on
  // the tree. It is constrained only while the state lemmas hold, so the assumption can
  // always be met and cannot hide a failing trace.
  always_comb begin
    if (&lemma[SD_STATES-1:0]) begin
      assume (best_ok);
    end
  end

  // Keep the best metric and its group from the step before
  always_ff @(posedge clk) begin
    if (in_valid) begin
      floor_pm    <= in_start ? '0 : pm[best];
      floor_group <= best[STATE_W-1:2];
    end
  end

  // Bound every state, and one state of every group, from the floor
  always_comb begin
    for (int s = 0; s < SD_STATES; s++) begin
      lemma[s] = !active || METRIC_W'(pm[s] - floor_pm) <= METRIC_W'(SPREAD_LIMIT);
    end
    for (int g = 0; g < GROUPS; g++) begin
      lemma[SD_STATES+g] = !active ||
          METRIC_W'(pm[4*g+floor_group] - floor_pm) <= METRIC_W'(STEP_MAX);
    end
  end

  // Assume every lemma one clock back
  always_ff @(posedge clk) begin
    lemma_held <= lemma;
  end

  always_comb begin
    assume (&lemma_held);
  end

  // Compare every pair of states in both directions
  always_comb begin
    spread_ok = 1'b1;
    for (int i = 0; i < SD_STATES; i++) begin
      for (int j = i + 1; j < SD_STATES; j++) begin
        logic [METRIC_W-1:0] ahead;
        logic [METRIC_W-1:0] behind;
        ahead  = pm[i] - pm[j];
        behind = pm[j] - pm[i];
        if (ahead > METRIC_W'(SPREAD_LIMIT) && behind > METRIC_W'(SPREAD_LIMIT)) begin
          spread_ok = 1'b0;
        end
      end
    end
  end

  // Check one lemma, or the spread once every state lemma holds
  always_comb begin
    if (CHECK < LEMMAS) begin
      assert (lemma[CHECK]);
    end else if (active && &lemma[SD_STATES-1:0]) begin
      assert (spread_ok);
    end
  end

endmodule
