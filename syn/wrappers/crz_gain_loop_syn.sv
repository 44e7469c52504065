// Gain loop with flat ports for block layout

module crz_gain_loop_syn
  import crz_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           chan_rst,
    input  logic                           gain_freeze,
    input  logic                           est_start,
    input  logic                           est_start_frozen,
    input  logic                           est_start_bank,
    input  logic                           est_gain_load,
    input  logic        [             7:0] est_gain_value,
    input  logic                           est_same_sector,
    output logic        [             7:0] est_gain_now,
    input  logic                           err_update,
    input  logic                           err_hold,
    input  logic signed [GAIN_ERROR_W-1:0] err_gain_error,
    input  logic        [             3:0] err_gain_shift,
    input  logic                           sample_valid,
    input  logic                           next_bank,
    input  crz_retry_e                     next_retry,
    input  logic        [ GAIN_CODE_W-1:0] gain_default_0,
    input  logic        [ GAIN_CODE_W-1:0] gain_default_1,
    output logic        [ GAIN_CODE_W-1:0] gain_code
);

  crz_cfg_if cfg (.clk(clk));
  crz_acq_est_if est (.clk(clk));
  crz_loop_err_if err (.clk(clk));

  // Tie off everything but the freeze and the zone gain defaults
  always_comb begin
    for (int b = 0; b < 2; b++) cfg.bank[b] = '0;
    cfg.bank[0].gain.gain_default = gain_default_0;
    cfg.bank[1].gain.gain_default = gain_default_1;
    cfg.glb                       = '0;
    cfg.glb.gain_freeze           = gain_freeze;
  end
  assign cfg.chan_rst     = chan_rst;

  assign est.start        = est_start;
  assign est.start_frozen = est_start_frozen;
  assign est.start_bank   = est_start_bank;
  assign est.gain_load    = est_gain_load;
  assign est.gain_value   = est_gain_value;
  assign est.same_sector  = est_same_sector;

  assign err.update       = err_update;
  assign err.hold         = err_hold;
  assign err.gain_error   = err_gain_error;
  assign err.gain_shift   = err_gain_shift;

  crz_gain_loop u_gain_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .est         (est),
      .err         (err),
      .sample_valid(sample_valid),
      .next_bank   (next_bank),
      .next_retry  (next_retry),
      .gain_code   (gain_code)
  );

  assign est_gain_now = est.gain_now;

endmodule
