// Timing loop netlist behind the unit's own ports

module crz_timing_loop
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           crz_cfg_if.unit                           cfg,
           crz_acq_est_if.timing                     est,
           crz_loop_err_if.timing                    err,
    output logic                  [PHASE_CODE_W-1:0] phase_code,
    output logic signed           [      FREQ_W-1:0] freq
);

  crz_timing_param_t [1:0] timing;

  assign timing[0] = cfg.bank[0].timing;
  assign timing[1] = cfg.bank[1].timing;

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_timing_loop_syn u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .chan_rst         (cfg.chan_rst),
      .timing_freeze    (cfg.glb.timing_freeze),
      .timing           (timing),
      .est_start        (est.start),
      .est_start_bank   (est.start_bank),
      .est_start_frozen (est.start_frozen),
      .est_sector_frozen(est.sector_frozen),
      .est_coarse_step  (est.coarse_step),
      .est_coarse_turn  (est.coarse_turn),
      .est_fit          (est.fit),
      .est_fit_target   (est.fit_target),
      .est_freq_load    (est.freq_load),
      .est_freq_value   (est.freq_value),
      .est_same_sector  (est.same_sector),
      .est_applied_code (est.applied_code),
      .err_update       (err.update),
      .err_hold         (err.hold),
      .err_timing_error (err.timing_error),
      .err_kp_shift     (err.kp_shift),
      .err_ki_shift     (err.ki_shift),
      .phase_code       (phase_code),
      .freq             (freq)
  );

endmodule
