// Loop error unit with flat ports for block layout

module crz_loop_error_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     chan_rst,
    input  crz_target_t       [                 1:0] target,
    input  crz_gain_param_t   [                 1:0] gain,
    input  crz_timing_param_t [                 1:0] timing,
    input  logic                                     dec_valid,
    input  logic              [           LANES-1:0] dec_x,
    input  logic              [LANES-1:0][EQ_W-1:0]  dec_y,
    input  logic              [           LANES-1:0] dec_erase,
    input  crz_tag_t                                 dec_tag,
    input  logic                                     dec_restart,
    input  logic                                     acq_preamble,
    input  logic                                     acq_sync,
    input  logic                                     acq_sector_end,
    input  logic                                     est_start,
    input  logic                                     est_start_bank,
    input  logic                                     est_start_frozen,
    input  logic                                     est_sector_frozen,
    input  logic                                     est_fit,
    input  logic              [                19:0] est_fit_target,
    input  logic                                     est_freq_load,
    input  logic              [                15:0] est_freq_value,
    input  logic                                     est_gain_load,
    input  logic              [                 7:0] est_gain_value,
    input  logic                                     est_dd_ready,
    input  logic                                     est_dd_settled,
    input  logic                                     est_same_sector,
    output logic                                     err_update,
    output logic                                     err_hold,
    output logic signed       [TIMING_ERROR_W-1:0]   err_timing_error,
    output logic signed       [  GAIN_ERROR_W-1:0]   err_gain_error,
    output logic              [                 3:0] err_kp_shift,
    output logic              [                 3:0] err_ki_shift,
    output logic              [                 3:0] err_gain_shift
);

  crz_cfg_if cfg (.clk(clk));
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_if acq (.clk(clk));
  crz_acq_est_if est (.clk(clk));
  crz_loop_err_if err (.clk(clk));

  // Tie off the zone fields and controls that the error unit does not read
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b]        = '0;
      cfg.bank[b].target = target[b];
      cfg.bank[b].gain   = gain[b];
      cfg.bank[b].timing = timing[b];
    end
    cfg.glb = '0;
  end
  assign cfg.chan_rst       = chan_rst;

  assign dec.valid          = dec_valid;
  assign dec.x              = dec_x;
  assign dec.y              = dec_y;
  assign dec.erase          = dec_erase;
  assign dec.tag            = dec_tag;
  assign dec.restart        = dec_restart;

  assign acq.preamble       = acq_preamble;
  assign acq.sync           = acq_sync;
  assign acq.sector_end     = acq_sector_end;

  assign est.start          = est_start;
  assign est.start_bank     = est_start_bank;
  assign est.start_frozen   = est_start_frozen;
  assign est.sector_frozen  = est_sector_frozen;
  assign est.fit            = est_fit;
  assign est.fit_target     = est_fit_target;
  assign est.freq_load      = est_freq_load;
  assign est.freq_value     = est_freq_value;
  assign est.gain_load      = est_gain_load;
  assign est.gain_value     = est_gain_value;
  assign est.dd_ready       = est_dd_ready;
  assign est.dd_settled     = est_dd_settled;
  assign est.same_sector    = est_same_sector;

  crz_loop_error #(
      .LANES(LANES)
  ) u_loop_error (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .dec  (dec),
      .acq  (acq),
      .est  (est),
      .err  (err)
  );

  assign err_update       = err.update;
  assign err_hold         = err.hold;
  assign err_timing_error = err.timing_error;
  assign err_gain_error   = err.gain_error;
  assign err_kp_shift     = err.kp_shift;
  assign err_ki_shift     = err.ki_shift;
  assign err_gain_shift   = err.gain_shift;

endmodule
