// Path-metric spread proof

module crz_sd_pm_formal
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned METRIC_W = 6,
    parameter int unsigned BRANCH_W = 4,
    parameter int unsigned BIT_MAX  = 5
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic                           in_start,
    input logic [PATHS-1:0][BRANCH_W-1:0] in_bm
);

  logic [SD_STATES-1:0][METRIC_W-1:0] pm;
  logic [SD_STATES-1:0][         1:0] survivor;
  logic [    PATHS-1:0][METRIC_W-1:0] cand;
  logic                               primed;
  logic                               spread_ok;
  logic                               groups_ok;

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

  // Step on every clock, because a clock without in_valid leaves every metric unchanged
  always_comb begin
    if (!first_cycle) begin
      assume (in_valid);
    end
  end

  // Limit each step metric to two branch metrics
  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      assume (in_bm[path] <= BRANCH_W'(2 * BIT_MAX));
    end
  end

  // Note when the metrics hold a window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed <= 1'b0;
    end else if (in_valid && in_start) begin
      primed <= 1'b1;
    end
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
        if (ahead > METRIC_W'(4 * BIT_MAX) && behind > METRIC_W'(4 * BIT_MAX)) begin
          spread_ok = 1'b0;
        end
      end
    end
  end

  // Keep a state near the minimum in every predecessor group, which makes the spread inductive
  always_comb begin
    groups_ok = 1'b1;
    for (int g = 0; g < SD_STATES / 4; g++) begin
      logic near;
      near = 1'b0;
      for (int q = 0; q < 4; q++) begin
        logic low;
        low = 1'b1;
        for (int j = 0; j < SD_STATES; j++) begin
          logic [METRIC_W-1:0] ahead;
          ahead = pm[4*g+q] - pm[j];
          if (!ahead[METRIC_W-1] && ahead > METRIC_W'(2 * BIT_MAX)) begin
            low = 1'b0;
          end
        end
        near = near | low;
      end
      groups_ok = groups_ok & near;
    end
  end

  // Check the spread in every state
  always_ff @(posedge clk) begin
    if (!first_cycle && primed) begin
      assert (spread_ok);
      assert (groups_ok);
    end
  end

endmodule
