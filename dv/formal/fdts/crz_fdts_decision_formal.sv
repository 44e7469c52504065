// FDTS whole-decision proof harness

module crz_fdts_decision_formal
  import crz_pkg::*;
#(
    parameter int unsigned LANES    = 4,
    // Samples are drawn from this many bits, sign-extended to EQ_W and shifted left
    parameter int unsigned SAMPLE_W = EQ_W,
    parameter int unsigned SAMPLE_SHIFT = 0,
    // Target taps are drawn from this many bits and sign-extended to TARGET_W
    parameter int unsigned TAP_W    = TARGET_W,
    // 1 starts every trace in reset, 0 leaves the first state free
    parameter bit          FROM_RESET = 1,
    // 1 holds both banks at TARGET (g0 in the low bits), 0 leaves the taps free
    parameter bit          FIX_TARGET = 0,
    parameter logic [TARGET_TAPS*TAP_W-1:0] TARGET = '0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     chan_rst,
    input logic                                     valid,
    input logic                                     start,
    input logic        [LANES-1:0][ SAMPLE_W-1:0]   sample,
    input logic        [LANES-1:0]                  erase,
    input logic        [TARGET_TAPS-1:0][TAP_W-1:0] taps_zero,
    input logic        [TARGET_TAPS-1:0][TAP_W-1:0] taps_one,
    input logic                                     bank
);

  logic started;
  logic [TARGET_TAPS-1:0][TAP_W-1:0] taps_zero_held;
  logic [TARGET_TAPS-1:0][TAP_W-1:0] taps_one_held;
  logic bank_held;
  logic [LANES-1:0][EQ_W-1:0] data;
  crz_target_t target_zero;
  crz_target_t target_one;
  crz_zone_t zone_zero;
  crz_zone_t zone_one;

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W    (EQ_W)
  ) eq (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));

  // Widen the narrow samples and taps
  always_comb begin
    for (int i = 0; i < LANES; i++) data[i] = EQ_W'($signed(sample[i])) << SAMPLE_SHIFT;
    for (int m = 0; m < TARGET_TAPS; m++) begin
      target_zero.g[m] = TARGET_W'($signed(taps_zero[m]));
      target_one.g[m]  = TARGET_W'($signed(taps_one[m]));
    end
  end

  // Drive the zone banks and the sample stream
  always_comb begin
    zone_zero = '0;
    zone_zero.target = target_zero;
    zone_one = '0;
    zone_one.target = target_one;
  end

  assign cfg.bank[0] = zone_zero;
  assign cfg.bank[1] = zone_one;
  assign cfg.glb = '0;
  assign cfg.chan_rst = chan_rst;
  assign eq.valid = valid;
  assign eq.data = data;
  assign eq.erase = erase;
  assign eq.tag = '{start: start, bank: bank, zone: '0, retry: RETRY_NORMAL};

  crz_fdts #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .eq   (eq),
      .dec  (dec)
  );

  crz_fdts_checker #(
      .LANES(LANES)
  ) u_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .chan_rst   (chan_rst),
      .target     (bank ? target_one : target_zero),
      .eq_valid   (valid),
      .eq_data    (data),
      .eq_start   (start),
      .dec_valid  (dec.valid),
      .dec_x      (dec.x),
      .dec_start  (dec.tag.start),
      .dec_restart(dec.restart),
      .unit_open  (dut.start_open)
  );

  // Start in reset, or from any state
  initial started = !FROM_RESET;
  always @(posedge clk) begin
    started <= 1'b1;
    taps_zero_held <= taps_zero;
    taps_one_held <= taps_one;
    bank_held <= bank;
  end

  // Keep the targets and the bank for the whole trace
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (taps_zero == taps_zero_held);
    if (started) assume (taps_one == taps_one_held);
    if (started) assume (bank == bank_held);
    if (FIX_TARGET) assume (taps_zero == TARGET && taps_one == TARGET);
  end

endmodule
