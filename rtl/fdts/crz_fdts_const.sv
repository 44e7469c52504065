// FDTS plane thresholds

module crz_fdts_const
  import crz_pkg::*;
#(
    parameter int unsigned K_W = 14
) (
    input  logic                             clk,
    input  crz_target_t                      target,
    output logic        [3:0][15:0][K_W-1:0] threshold,
    output logic        [ 7:0][7:0][K_W-1:0] level_threshold,
    output logic        [      7:1][K_W-1:0] flat_threshold,
    output logic        [ EQ_W-1:0]          scan_threshold,
    output logic                             scan_invert
);

  localparam int unsigned SQUARE_W = 10;
  localparam int unsigned ENERGY_W = 12;

  logic signed [SQUARE_W-1:0] g0;
  logic signed [SQUARE_W-1:0] g1;
  logic signed [SQUARE_W-1:0] g2;
  logic signed [SQUARE_W-1:0] level[4];
  logic [SQUARE_W-1:0] square[4];
  logic [ENERGY_W-1:0] energy[4][8];

  // Pick the square of one level from its three symbol signs
  function automatic int unsigned square_index(input logic first, input logic second,
                                               input logic third);
    return {30'd0, first != second, first != third};
  endfunction

  assign g0 = SQUARE_W'($signed(target.g[0]));
  assign g1 = SQUARE_W'($signed(target.g[1]));
  assign g2 = SQUARE_W'($signed(target.g[2]));

  // Form the four level magnitudes
  assign level[0] = g0 + g1 + g2;
  assign level[1] = g0 + g1 - g2;
  assign level[2] = g0 - g1 + g2;
  assign level[3] = g0 - g1 - g2;

  // Square them
  always_ff @(posedge clk) begin
    for (int q = 0; q < 4; q++) begin
      square[q] <= level[q] * level[q];
    end
  end

  // Sum path energies for every feedback pair
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      for (int p = 0; p < 8; p++) begin
        energy[h][p] = ENERGY_W'(square[square_index(p[2], h[1], h[0])]) +
            ENERGY_W'(square[square_index(p[1], p[2], h[1])]) +
            ENERGY_W'(square[square_index(p[0], p[1], p[2])]);
      end
    end
  end

  // Take four times the energy difference of each root-differing pair. Add 1 behind x(d-1) = 0,
  // where a tie must go to 0, so that every plane test can use the same >= comparison.
  always_ff @(posedge clk) begin
    for (int h = 0; h < 4; h++) begin
      for (int plane = 0; plane < 16; plane++) begin
        logic signed [K_W-1:0] difference;
        difference = $signed({2'b00, energy[h][4+plane/4]}) - $signed({2'b00, energy[h][plane%4]});
        threshold[h][plane] <= (difference <<< 2) + K_W'(h < 2);
      end
    end
  end

  // Pair every path behind level one with every path behind level zero
  always_ff @(posedge clk) begin
    for (int high = 0; high < 8; high++) begin
      for (int low = 0; low < 8; low++) begin
        logic signed [K_W-1:0] difference;
        difference = $signed({2'b00, energy[3][high]}) - $signed({2'b00, energy[0][low]});
        level_threshold[high][low] <= difference <<< 2;
      end
    end
  end

  // Find the first nonzero tap for the transition scan. A zero target gets a threshold of 1, so
  // that a zero sample, which is its own negation, never sets the level.
  always_ff @(posedge clk) begin
    if (g0 != '0) begin
      scan_threshold <= EQ_W'(g0 < 0 ? -g0 : g0) << 4;
      scan_invert    <= g0 < 0;
    end else if (g1 != '0) begin
      scan_threshold <= EQ_W'(g1 < 0 ? -g1 : g1) << 4;
      scan_invert    <= g1 < 0;
    end else if (g2 != '0) begin
      scan_threshold <= EQ_W'(g2 < 0 ? -g2 : g2) << 4;
      scan_invert    <= g2 < 0;
    end else begin
      scan_threshold <= EQ_W'(1);
      scan_invert    <= 1'b0;
    end
  end

  // Pair the flat path behind level one with each path that leaves it
  always_ff @(posedge clk) begin
    for (int change = 1; change < 8; change++) begin
      logic signed [K_W-1:0] difference;
      difference = $signed({2'b00, energy[3][7]}) - $signed({2'b00, energy[3][7^change]});
      flat_threshold[change] <= difference <<< 2;
    end
  end

endmodule
