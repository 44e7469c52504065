// Circulant rotator stage

module crz_ldpc_rotate #(
    parameter int unsigned Z = crz_pkg::LDPC_Z,
    parameter int unsigned W = 8,
    parameter bit LEFT = 1'b1,
    parameter int unsigned FIRST_BIT = 0,
    parameter int unsigned LAST_BIT = 7
) (
    input logic [Z-1:0][W-1:0] data_in,
    input logic [$clog2(Z)-1:0] amount,
    output logic [Z-1:0][W-1:0] data_out
);

  localparam int unsigned LEVELS = LAST_BIT - FIRST_BIT + 1;

  logic [LEVELS:0][Z-1:0][W-1:0] level;

  assign level[0] = data_in;

  // Rotate by one power of two per amount bit
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned STEP = 1 << (FIRST_BIT + l);

    for (genvar i = 0; i < Z; i++) begin : g_lane
      localparam int unsigned SOURCE = LEFT ? (i + STEP) % Z : (i + Z - STEP) % Z;

      assign level[l+1][i] = amount[FIRST_BIT+l] ? level[l][SOURCE] : level[l][i];
    end
  end

  assign data_out = level[LEVELS];

endmodule
