// FDTS plane tests for one lane

module crz_fdts_planes #(
    parameter int unsigned PROD_W = 12,
    parameter int unsigned K_W    = 14
) (
    input  logic [2:0][ 2:0][PROD_W-1:0] product,
    input  logic [3:0][15:0][   K_W-1:0] threshold,
    output logic [3:0][15:0]             wins
);

  localparam int unsigned FORM_W = K_W + 1;

  logic signed [FORM_W-1:0] sum_a;
  logic signed [FORM_W-1:0] sum_b;
  logic signed [FORM_W-1:0] sum_c;
  logic signed [FORM_W-1:0] form  [3][3];

  // Return product of sample d+t with tap m
  function automatic logic signed [FORM_W-1:0] tap_product(input int t, input int m);
    return FORM_W'($signed(product[t][m]));
  endfunction

  // Form the three matched sums
  assign sum_a = tap_product(0, 0) + tap_product(1, 1) + tap_product(2, 2);
  assign sum_b = tap_product(1, 0) + tap_product(2, 1);
  assign sum_c = tap_product(2, 0);

  // Build the nine distinct plane forms, indexed by delta + 1
  always_comb begin
    for (int d1 = 0; d1 < 3; d1++) begin
      for (int d2 = 0; d2 < 3; d2++) begin
        form[d1][d2] = sum_a;
        if (d1 == 0) form[d1][d2] = form[d1][d2] - sum_b;
        if (d1 == 2) form[d1][d2] = form[d1][d2] + sum_b;
        if (d2 == 0) form[d1][d2] = form[d1][d2] - sum_c;
        if (d2 == 2) form[d1][d2] = form[d1][d2] + sum_c;
      end
    end
  end

  // Test every plane against its threshold. A tie goes to the previous bit x(d-1), which is h[1],
  // so that a negated read, whose feedback is complemented, gives the complement.
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      for (int plane = 0; plane < 16; plane++) begin
        logic [1:0] d1;
        logic [1:0] d2;
        logic signed [FORM_W-1:0] bound;
        d1 = 2'd1 + 2'(plane[3]) - 2'(plane[1]);
        d2 = 2'd1 + 2'(plane[2]) - 2'(plane[0]);
        bound = FORM_W'($signed(threshold[h][plane]));
        wins[h][plane] = h[1] ? form[d1][d2] >= bound : form[d1][d2] > bound;
      end
    end
  end

endmodule
