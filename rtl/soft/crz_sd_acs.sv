// Radix-4 add-compare-select

module crz_sd_acs
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned BRANCH_W = STEP_BM_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic                                in_start,
    input  logic [PATHS-1:0][BRANCH_W-1:0] in_bm,
    output logic [SD_STATES-1:0][METRIC_W-1:0] pm,
    output logic [SD_STATES-1:0][          1:0] survivor,
    output logic [PATHS-1:0][METRIC_W-1:0] cand
);

  logic                                primed;
  logic [SD_STATES-1:0][3:0][METRIC_W-1:0] metric;
  logic [SD_STATES-1:0][1:0]           pick;

  // Compare two wrapped metrics
  function automatic logic below(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b);
    logic [METRIC_W-1:0] diff;
    diff = a - b;
    return diff[METRIC_W-1];
  endfunction

  // Add the step metrics to the four predecessors
  always_comb begin
    for (int s = 0; s < SD_STATES; s++) begin
      for (int q = 0; q < 4; q++) begin
        logic [METRIC_W-1:0] base;
        base = in_start ? '0 : pm[4*(s%4)+q];
        metric[s][q] = base + METRIC_W'(in_bm[4*s+q]);
      end
    end
  end

  // Select the smallest, ties to the lowest predecessor
  always_comb begin
    for (int s = 0; s < SD_STATES; s++) begin
      logic b10, b20, b30, b21, b31, b32;
      b10 = below(metric[s][1], metric[s][0]);
      b20 = below(metric[s][2], metric[s][0]);
      b30 = below(metric[s][3], metric[s][0]);
      b21 = below(metric[s][2], metric[s][1]);
      b31 = below(metric[s][3], metric[s][1]);
      b32 = below(metric[s][3], metric[s][2]);
      if (!b10 && !b20 && !b30) begin
        pick[s] = 2'd0;
      end else if (b10 && !b21 && !b31) begin
        pick[s] = 2'd1;
      end else if (b20 && b21 && !b32) begin
        pick[s] = 2'd2;
      end else begin
        pick[s] = 2'd3;
      end
    end
  end

  // Update the path metrics
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int s = 0; s < SD_STATES; s++) begin
        pm[s]       <= metric[s][pick[s]];
        survivor[s] <= pick[s];
        for (int q = 0; q < 4; q++) begin
          cand[4*s+q] <= metric[s][q];
        end
      end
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

endmodule
