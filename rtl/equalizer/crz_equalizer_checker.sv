// Equalizer adaptation checker

module crz_equalizer_checker
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic                                       clk,
    input logic                                       flush,
    input logic                                       eq_adapt,
    input logic                                       load,
    input logic        [     LANES-1:0]               weight,
    input logic signed [EQ_ERROR_W-1:0]               error_s1    [LANES],
    input logic        [   EQ_TAPS-1:0][EQ_ACC_W-1:0] accumulators
);

  localparam int unsigned WIDE_W = EQ_ACC_W + 1;
  localparam logic signed [EQ_ACC_W-1:0] ACC_MAX = EQ_ACC_W'(2 ** (EQ_ACC_W - 1) - 1);
  localparam logic signed [EQ_ACC_W-1:0] ACC_MIN = EQ_ACC_W'(-(2 ** (EQ_ACC_W - 1)));

  logic signed [EQ_ACC_W-1:0] pair_low;
  logic signed [EQ_ACC_W-1:0] pair_high;
  logic signed [WIDE_W-1:0] pair_difference;
  logic pair_railed;

  assign pair_low = $signed(accumulators[EQ_CURSOR_TAP-1]);
  assign pair_high = $signed(accumulators[EQ_CURSOR_TAP+1]);
  assign pair_difference = WIDE_W'(pair_high) - WIDE_W'(pair_low);
  assign pair_railed = pair_low == ACC_MAX || pair_low == ACC_MIN
      || pair_high == ACC_MAX || pair_high == ACC_MIN;

  // Freeze holds every accumulator exactly
  assert property (@(posedge clk) disable iff (flush) !eq_adapt && !load |=> accumulators == $past(
      accumulators
  ));

  // A clock with no selected lane leaves the taps alone at its update
  assert property (@(posedge clk) disable iff (flush)
                   weight == '0 ##4 !load |=> accumulators == $past(
      accumulators
  ));

  // Excluded lanes add nothing
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (flush) !weight[lane] |=> error_s1[lane] == '0);
  end

  // Only a load moves the main cursor
  assert property (@(posedge clk) disable iff (flush) !load |=> accumulators[EQ_CURSOR_TAP] == $past(
      accumulators[EQ_CURSOR_TAP]
  ));

  // The taps beside the main cursor move together until one saturates
  assert property (@(posedge clk) disable iff (flush) !load |=> pair_difference == $past(
      pair_difference
  ) || pair_railed);

endmodule

`ifndef SYNTHESIS
bind crz_eq_lms crz_equalizer_checker #(
    .LANES(LANES)
) u_equalizer_checker (
    .clk         (clk),
    .flush       (flush),
    .eq_adapt    (cfg.glb.eq_adapt),
    .load        (load),
    .weight      (weight),
    .error_s1    (error_s1),
    .accumulators(accumulator)
);
`endif
