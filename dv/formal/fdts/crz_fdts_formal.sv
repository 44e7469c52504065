// FDTS proof harness

module crz_fdts_formal
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              chan_rst,
    input logic                              valid,
    input logic                              start,
    input logic        [LANES-1:0][EQ_W-1:0] data,
    input logic        [LANES-1:0]           erase,
    input crz_target_t                       target_zero,
    input crz_target_t                       target_one,
    input logic                              bank
);

  logic started;
  crz_target_t target_zero_held;
  crz_target_t target_one_held;
  logic bank_held;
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

  // Show that decisions of both values and a restart are reached
  cover property (@(posedge clk) rst_n && dec.valid && dec.x[0] && !dec.x[LANES-1]);
  cover property (@(posedge clk) rst_n && dec.valid && dec.restart);

  // Start every trace in reset
  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    target_zero_held <= target_zero;
    target_one_held <= target_one;
    bank_held <= bank;
  end

  // Keep the targets and the bank for the whole trace
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (target_zero == target_zero_held);
    if (started) assume (target_one == target_one_held);
    if (started) assume (bank == bank_held);
  end

endmodule
