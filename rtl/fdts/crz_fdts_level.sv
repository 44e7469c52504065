// FDTS track level ahead of a sector

module crz_fdts_level
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned SUM_W = 14,
    parameter int unsigned K_W   = 14
) (
    input  logic [      3:0][SUM_W-1:0]          sum,
    input  logic [      7:0][    7:0][K_W-1:0] threshold,
    input  logic [      7:1][K_W-1:0]          flat_threshold,
    input  logic [LANES+1:0][ EQ_W-1:0]          window,
    output logic                                 level,
    output logic                                 open
);

  localparam int unsigned FORM_W = K_W + 2;

  logic signed [FORM_W-1:0] form[3][3][3];
  logic [7:0][7:0] high_wins;
  logic [7:0][7:0] low_wins;
  logic high_best;
  logic low_best;
  logic high_flat;
  logic low_flat;
  logic sign_level;
  logic nonzero_window;

  // Build the 27 plane forms, indexed by delta + 1
  always_comb begin
    for (int d0 = 0; d0 < 3; d0++) begin
      for (int d1 = 0; d1 < 3; d1++) begin
        for (int d2 = 0; d2 < 3; d2++) begin
          logic signed [FORM_W-1:0] lead;
          logic signed [FORM_W-1:0] tail;
          lead = FORM_W'($signed(sum[0]));
          if (d0 == 0) lead = lead - FORM_W'($signed(sum[1]));
          if (d0 == 2) lead = lead + FORM_W'($signed(sum[1]));
          tail = '0;
          if (d1 == 0) tail = tail - FORM_W'($signed(sum[2]));
          if (d1 == 2) tail = tail + FORM_W'($signed(sum[2]));
          if (d2 == 0) tail = tail - FORM_W'($signed(sum[3]));
          if (d2 == 2) tail = tail + FORM_W'($signed(sum[3]));
          form[d0][d1][d2] = lead + tail;
        end
      end
    end
  end

  // Test every pair of a level-one path and a level-zero path both ways
  always_comb begin
    for (int high = 0; high < 8; high++) begin
      for (int low = 0; low < 8; low++) begin
        logic [1:0] d0;
        logic [1:0] d1;
        logic [1:0] d2;
        logic signed [FORM_W-1:0] bound;
        d0 = 2'd1 + 2'(high[2]) - 2'(low[2]);
        d1 = 2'd1 + 2'(high[1]) - 2'(low[1]);
        d2 = 2'd1 + 2'(high[0]) - 2'(low[0]);
        bound = FORM_W'($signed(threshold[high][low]));
        high_wins[high][low] = form[d0][d1][d2] >= bound;
        low_wins[high][low] = form[d0][d1][d2] <= bound;
      end
    end
  end

  // Vote for each level
  always_comb begin
    high_best = 1'b0;
    low_best  = 1'b0;
    for (int high = 0; high < 8; high++) high_best |= &high_wins[high];
    for (int low = 0; low < 8; low++) begin
      logic all_high;
      all_high = 1'b1;
      for (int high = 0; high < 8; high++) all_high &= low_wins[high][low];
      low_best |= all_high;
    end
  end

  // Test whether the flat path is the best behind each level
  always_comb begin
    high_flat = 1'b1;
    low_flat  = 1'b1;
    for (int change = 1; change < 8; change++) begin
      logic signed [FORM_W-1:0] flat_form;
      logic signed [FORM_W-1:0] bound;
      flat_form = '0;
      if (change[2]) flat_form = flat_form + FORM_W'($signed(sum[1]));
      if (change[1]) flat_form = flat_form + FORM_W'($signed(sum[2]));
      if (change[0]) flat_form = flat_form + FORM_W'($signed(sum[3]));
      bound = FORM_W'($signed(flat_threshold[change]));
      high_flat &= flat_form >= bound;
      low_flat &= flat_form <= -bound;
    end
  end

  // Break a tie on the sign of the first nonzero sample
  always_comb begin
    nonzero_window = 1'b0;
    sign_level = 1'b0;
    for (int i = 0; i < LANES + 2; i++) begin
      if (!nonzero_window && window[i] != '0) begin
        sign_level = !window[i][EQ_W-1];
        nonzero_window = 1'b1;
      end
    end
  end

  assign level = high_best && (!low_best || sign_level);

  // Keep the start open when both levels fit a flat track or every sample is zero. Such a window
  // holds no level, so any choice would differ between a read and its negation.
  assign open = (high_flat && low_flat) || !nonzero_window;

endmodule
