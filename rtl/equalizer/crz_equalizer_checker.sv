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
    input logic                                       apply,
    input logic                                       restart,
    input logic        [         1:0]                 x,
    input logic        [         1:0][      EQ_W-1:0] y,
    input crz_target_t                                target,
    input logic        [     LANES-1:0]               weight,
    input logic signed [EQ_ERROR_W-1:0]               error_s1    [  LANES],
    input logic        [ EQ_HELD_W-1:0]               held_s8,
    input logic signed [  EQ_AMP_W-1:0]               free_amp_s6 [EQ_TAPS],
    input logic signed [    EQ_AMP_W:0]               pair_amp_s6,
    input logic        [   EQ_TAPS-1:0][EQ_ACC_W-1:0] accumulators
);

  localparam int unsigned WIDE_W = EQ_ACC_W + 1;
  localparam logic signed [EQ_ACC_W-1:0] ACC_MAX = EQ_ACC_W'(2 ** (EQ_ACC_W - 1) - 1);
  localparam logic signed [EQ_ACC_W-1:0] ACC_MIN = EQ_ACC_W'(-(2 ** (EQ_ACC_W - 1)));

  logic signed [EQ_AMP_W-1:0] free_amp_s7[EQ_TAPS];
  logic signed [EQ_AMP_W-1:0] free_amp_s8[EQ_TAPS];
  logic signed [EQ_AMP_W:0] pair_amp_s7;
  logic signed [EQ_AMP_W:0] pair_amp_s8;
  logic signed [EQ_AMP_W-1:0] free_amp_before[EQ_TAPS];
  logic signed [EQ_AMP_W:0] pair_amp_before;

  logic [EQ_TAPS-1:0][EQ_ACC_W-1:0] accumulators_before;
  logic [EQ_HELD_W-1:0] held_before;
  logic updated;
  longint bound_before;
  logic railed;
  logic signed [WIDE_W-1:0] held_change;
  logic signed [WIDE_W-1:0] pair_difference;
  logic signed [WIDE_W-1:0] pair_difference_before;
  longint amplitude_change;
  longint bound;
  logic [1:0] restart_weight;
  int restart_error[2];

  // Bring the amplitude vector to the update clock
  always_ff @(posedge clk) begin
    free_amp_s7 <= free_amp_s6;
    free_amp_s8 <= free_amp_s7;
    pair_amp_s7 <= pair_amp_s6;
    pair_amp_s8 <= pair_amp_s7;
  end

  // Rounding bound of the amplitude change of this clock's update
  always_comb begin
    bound = (pair_amp_s8 < 0) ? -longint'(pair_amp_s8) : longint'(pair_amp_s8);
    for (int j = 0; j < EQ_TAPS; j++) begin
      bound += (free_amp_s8[j] < 0) ? -longint'(free_amp_s8[j]) : longint'(free_amp_s8[j]);
    end
  end

  // Keep the state and the constraint of every update
  always_ff @(posedge clk) begin
    accumulators_before <= accumulators;
    held_before <= held_s8;
    bound_before <= bound;
    free_amp_before <= free_amp_s8;
    pair_amp_before <= pair_amp_s8;
    updated <= apply && !load && !flush;
  end

  // Measure what the last update did
  always_comb begin
    railed = 1'b0;
    for (int j = 0; j < EQ_TAPS; j++) begin
      if ($signed(accumulators[j]) == ACC_MAX || $signed(accumulators[j]) == ACC_MIN) railed = 1'b1;
    end
    held_change = WIDE_W'($signed(accumulators[held_before])) -
        WIDE_W'($signed(accumulators_before[held_before]));
    pair_difference = WIDE_W'($signed(accumulators[held_before+1])) -
        WIDE_W'($signed(accumulators[held_before-1]));
    pair_difference_before = WIDE_W'($signed(accumulators_before[held_before+1])) -
        WIDE_W'($signed(accumulators_before[held_before-1]));
    amplitude_change = longint'(pair_amp_before) *
        (longint'($signed(accumulators[held_before-1])) -
         longint'($signed(accumulators_before[held_before-1])));
    for (int j = 0; j < EQ_TAPS; j++) begin
      amplitude_change += longint'(free_amp_before[j]) *
          (longint'($signed(accumulators[j])) - longint'($signed(accumulators_before[j])));
    end
  end

  // Freeze holds every accumulator exactly
  assert property (@(posedge clk) disable iff (flush) !eq_adapt && !load |=> accumulators == $past(
      accumulators
  ));

  // A clock with no selected lane leaves the taps alone at its update
  assert property (@(posedge clk) disable iff (flush)
                   weight == '0 ##8 !load |=> accumulators == $past(
      accumulators
  ));

  // Excluded lanes add nothing
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (flush) !weight[lane] |=> error_s1[lane] == '0);
  end

  // Form the errors of lanes 0 and 1 over a track that stood at x[0] before lane 0
  always_ff @(posedge clk) begin
    int level_sum;
    int level_tail;
    int first_level;
    int second_level;
    level_sum  = 0;
    level_tail = 0;
    for (int m = 0; m < TARGET_TAPS; m++) level_sum += int'($signed(target.g[m]));
    for (int m = 1; m < TARGET_TAPS; m++) level_tail += int'($signed(target.g[m]));
    first_level = x[0] ? level_sum : -level_sum;
    second_level = (x[1] ? int'($signed(target.g[0])) : -int'($signed(target.g[0])))
        + (x[0] ? level_tail : -level_tail);
    restart_weight <= (!flush && restart) ? weight[1:0] : 2'b00;
    restart_error[0] <= int'($signed(y[0])) - first_level * (1 << TARGET_SHIFT);
    restart_error[1] <= int'($signed(y[1])) - second_level * (1 << TARGET_SHIFT);
  end

  // Check the errors that reach back across the edge of a restart clock
  for (genvar lane = 0; lane < 2; lane++) begin : g_restart
    a_restart_error :
    assert property (@(posedge clk) disable iff (flush)
                     restart_weight[lane] |-> int'(error_s1[lane]) == restart_error[lane])
    else $error("lane %0d of a restart clock reads bits before lane 0 other than x[0]", lane);
  end

  // Without an update or a load every accumulator holds
  assert property (@(posedge clk) disable iff (flush) !apply && !load |=> accumulators == $past(
      accumulators
  ));

  // An update never moves the held tap
  assert property (@(posedge clk) disable iff (flush) updated |-> held_change == '0);

  // The held tap's neighbours move together until one saturates
  assert property (@(posedge clk) disable iff (flush)
                   updated |-> pair_difference == pair_difference_before || railed);

  // The main-sample amplitude moves by rounding alone
  assert property (@(posedge clk) disable iff (flush)
                   updated && !railed |-> amplitude_change == 0
                   || (amplitude_change < bound_before && -amplitude_change < bound_before));

endmodule

`ifndef SYNTHESIS
bind crz_eq_lms crz_equalizer_checker #(
    .LANES(LANES)
) u_equalizer_checker (
    .clk         (clk),
    .flush       (flush),
    .eq_adapt    (cfg.glb.eq_adapt),
    .load        (load),
    .apply       (apply),
    .restart     (dec.valid && dec.restart),
    .x           (dec.x[1:0]),
    .y           (dec.y[1:0]),
    .target      (target),
    .weight      (weight),
    .error_s1    (error_s1),
    .held_s8     (held_s8),
    .free_amp_s6 (free_amp_s6),
    .pair_amp_s6 (pair_amp_s6),
    .accumulators(accumulator)
);
`endif
