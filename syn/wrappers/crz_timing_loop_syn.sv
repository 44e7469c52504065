// Timing loop with flat ports for block layout

module crz_timing_loop_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   chan_rst,
    input  logic                                   timing_freeze,
    input  crz_timing_param_t [               1:0] timing,
    input  logic                                   est_start,
    input  logic                                   est_start_bank,
    input  logic                                   est_start_frozen,
    input  logic                                   est_sector_frozen,
    input  logic                                   est_coarse_step,
    input  logic              [               3:0] est_coarse_turn,
    input  logic                                   est_fit,
    input  logic              [              19:0] est_fit_target,
    input  logic                                   est_freq_load,
    input  logic              [              15:0] est_freq_value,
    input  logic                                   est_same_sector,
    output logic              [              12:0] est_applied_code,
    input  logic                                   err_update,
    input  logic                                   err_hold,
    input  logic signed       [TIMING_ERROR_W-1:0] err_timing_error,
    input  logic              [               3:0] err_kp_shift,
    input  logic              [               3:0] err_ki_shift,
    output logic              [  PHASE_CODE_W-1:0] phase_code,
    output logic signed       [        FREQ_W-1:0] freq
);

  crz_cfg_if cfg (.clk(clk));
  crz_acq_est_if est (.clk(clk));
  crz_loop_err_if err (.clk(clk));

  // Tie off everything but the timing parameters and freeze
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b]        = '0;
      cfg.bank[b].timing = timing[b];
    end
    cfg.glb               = '0;
    cfg.glb.timing_freeze = timing_freeze;
  end
  assign cfg.chan_rst      = chan_rst;

  assign est.start         = est_start;
  assign est.start_bank    = est_start_bank;
  assign est.start_frozen  = est_start_frozen;
  assign est.sector_frozen = est_sector_frozen;
  assign est.coarse_step   = est_coarse_step;
  assign est.coarse_turn   = est_coarse_turn;
  assign est.fit           = est_fit;
  assign est.fit_target    = est_fit_target;
  assign est.freq_load     = est_freq_load;
  assign est.freq_value    = est_freq_value;
  assign est.same_sector   = est_same_sector;

  assign err.update        = err_update;
  assign err.hold          = err_hold;
  assign err.timing_error  = err_timing_error;
  assign err.kp_shift      = err_kp_shift;
  assign err.ki_shift      = err_ki_shift;

  crz_timing_loop #(
      .LANES(LANES)
  ) u_timing_loop (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .est       (est),
      .err       (err),
      .phase_code(phase_code),
      .freq      (freq)
  );

  assign est_applied_code = est.applied_code;

endmodule
