// Decision-directed offset loop

module crz_fe_offset
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                     clk,
    input  logic                     flush,
           crz_cfg_if.unit           cfg,
           crz_decision_if.dst       dec,
    output logic signed        [7:0] dc_offset
);

  localparam int unsigned ACC_W = 28;
  localparam int unsigned ACC_FRAC = 20;
  localparam int unsigned ERROR_W = EQ_W + 3;
  localparam int unsigned TOTAL_W = ERROR_W + 4;
  localparam int unsigned TAP_SUM_W = EQ_TAP_W + 4;
  localparam int unsigned TERM_W = 32;
  localparam int unsigned BASE_SHIFT = 17;

  crz_target_t target;
  logic [EQ_TAPS-1:0][EQ_TAP_W-1:0] factory_taps;
  logic [1:0] previous_x;
  logic signed [ERROR_W-1:0] error_r[LANES];
  logic signed [1:0] sign_r;
  logic [3:0] shift_r;
  logic enable_r;
  logic signed [TOTAL_W-1:0] total_r;
  logic [3:0] shift_s2;
  logic enable_s2;
  logic signed [ACC_W-1:0] accumulator;

  assign target = cfg.bank[dec.tag.bank].target;
  assign factory_taps = cfg.bank[dec.tag.bank].eq.taps;

  // Keep the last two decisions for the next clock's first lanes
  always_ff @(posedge clk) begin
    if (flush || !dec.valid) previous_x <= '0;
    else previous_x <= {dec.x[LANES-1], dec.x[LANES-2]};
  end

  // Subtract the ideal level from every unerased sample
  // Lanes 0 and 1 of a sector's first clock are left out, because their levels would need NRZ
  // bits from before the gate. In a restart clock they take x[0] as both bits before lane 0,
  // because the decisions can jump to the track level there.
  always_ff @(posedge clk) begin
    logic [LANES+1:0] bits;
    logic signed [TAP_SUM_W-1:0] tap_sum;
    bits = {dec.x, dec.restart ? {2{dec.x[0]}} : previous_x};
    for (int i = 0; i < LANES; i++) begin
      logic signed [ERROR_W-1:0] level;
      level = '0;
      for (int m = 0; m < TARGET_TAPS; m++) begin
        logic signed [ERROR_W-1:0] tap;
        tap   = ERROR_W'($signed(target.g[m]));
        level = bits[i+2-m] ? level + tap : level - tap;
      end
      error_r[i] <= (dec.valid && !dec.erase[i] && !(dec.tag.start && i < 2)) ?
          ERROR_W'($signed(dec.y[i])) - (level <<< 4) : '0;
    end
    tap_sum = '0;
    for (int j = 0; j < EQ_TAPS; j++) tap_sum += TAP_SUM_W'($signed(factory_taps[j]));
    sign_r   <= (tap_sum > 0) ? 2'sd1 : (tap_sum < 0) ? -2'sd1 : 2'sd0;
    shift_r  <= cfg.bank[dec.tag.bank].fe.dc_shift;
    enable_r <= dec.valid && !cfg.glb.dc_freeze && dec.tag.retry != RETRY_FROZEN;
  end

  // Sum the lanes in the offset direction
  always_ff @(posedge clk) begin
    logic signed [TOTAL_W-1:0] total;
    total = '0;
    for (int i = 0; i < LANES; i++) total += TOTAL_W'(error_r[i]);
    total_r   <= (sign_r == 2'sd0) ? '0 : (sign_r < 0) ? -total : total;
    shift_s2  <= shift_r;
    enable_s2 <= enable_r;
  end

  // Integrate with saturation
  always_ff @(posedge clk) begin
    if (flush) begin
      accumulator <= '0;
    end else if (enable_s2) begin
      logic signed [TERM_W-1:0] term;
      logic signed [TERM_W-1:0] sum;
      term = TERM_W'(total_r) <<< (BASE_SHIFT - 32'(shift_s2));
      sum  = TERM_W'(accumulator) + term;
      if (sum > TERM_W'(2 ** (ACC_W - 1) - 1)) accumulator <= ACC_W'(2 ** (ACC_W - 1) - 1);
      else if (sum < -TERM_W'(2 ** (ACC_W - 1))) accumulator <= ACC_W'(-(2 ** (ACC_W - 1)));
      else accumulator <= ACC_W'(sum);
    end
  end

  assign dc_offset = accumulator[ACC_W-1:ACC_FRAC];

endmodule
