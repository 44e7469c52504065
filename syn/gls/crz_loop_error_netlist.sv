// Loop error netlist behind the unit's own ports

module crz_loop_error
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic               clk,
    input logic               rst_n,
          crz_cfg_if.unit     cfg,
          crz_decision_if.dst dec,
          crz_acq_if.dst      acq,
          crz_acq_est_if.dst  est,
          crz_loop_err_if.src err
);

  crz_target_t [1:0] target;
  crz_gain_param_t [1:0] gain;
  crz_timing_param_t [1:0] timing;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign target[b] = cfg.bank[b].target;
    assign gain[b]   = cfg.bank[b].gain;
    assign timing[b] = cfg.bank[b].timing;
  end

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_loop_error_syn u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .chan_rst         (cfg.chan_rst),
      .target           (target),
      .gain             (gain),
      .timing           (timing),
      .dec_valid        (dec.valid),
      .dec_x            (dec.x),
      .dec_y            (dec.y),
      .dec_erase        (dec.erase),
      .dec_tag          (dec.tag),
      .dec_restart      (dec.restart),
      .acq_preamble     (acq.preamble),
      .acq_sync         (acq.sync),
      .acq_sector_end   (acq.sector_end),
      .est_start        (est.start),
      .est_start_bank   (est.start_bank),
      .est_start_frozen (est.start_frozen),
      .est_sector_frozen(est.sector_frozen),
      .est_fit          (est.fit),
      .est_fit_target   (est.fit_target),
      .est_freq_load    (est.freq_load),
      .est_freq_value   (est.freq_value),
      .est_gain_load    (est.gain_load),
      .est_gain_value   (est.gain_value),
      .est_dd_ready     (est.dd_ready),
      .est_dd_settled   (est.dd_settled),
      .est_same_sector  (est.same_sector),
      .err_update       (err.update),
      .err_hold         (err.hold),
      .err_timing_error (err.timing_error),
      .err_gain_error   (err.gain_error),
      .err_kp_shift     (err.kp_shift),
      .err_ki_shift     (err.ki_shift),
      .err_gain_shift   (err.gain_shift)
  );

endmodule
