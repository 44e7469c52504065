// FDTS hypothesis decisions for one lane

module crz_fdts_lane #(
    parameter int unsigned PROD_W = 12,
    parameter int unsigned K_W    = 14
) (
    input  logic [2:0][ 2:0][PROD_W-1:0] product,
    input  logic [3:0][15:0][   K_W-1:0] threshold,
    output logic [3:0]                   hypothesis
);

  logic [3:0][15:0] wins;

  crz_fdts_planes #(
      .PROD_W(PROD_W),
      .K_W   (K_W)
  ) u_planes (
      .product  (product),
      .threshold(threshold),
      .wins     (wins)
  );

  crz_fdts_vote u_vote (
      .wins      (wins),
      .hypothesis(hypothesis)
  );

endmodule
