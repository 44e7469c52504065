// Acquisition estimator netlist behind the unit's own ports

module crz_loop_acq
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic                                      clk,
    input logic                                      rst_n,
          crz_cfg_if.unit                            cfg,
          crz_sample_if.dst                          adc,
    input logic               [LANES-1:0][ADC_W-1:0] next_data,
    input logic               [LANES-1:0]            acq_flag,
          crz_decision_if.dst                        dec,
          crz_acq_est_if.src                         est
);

  crz_gain_param_t   [1:0] gain;
  crz_timing_param_t [1:0] timing;

  assign gain[0]   = cfg.bank[0].gain;
  assign gain[1]   = cfg.bank[1].gain;
  assign timing[0] = cfg.bank[0].timing;
  assign timing[1] = cfg.bank[1].timing;

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_loop_acq_syn u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .chan_rst         (cfg.chan_rst),
      .gain             (gain),
      .timing           (timing),
      .adc_valid        (adc.valid),
      .adc_data         (adc.data),
      .adc_erase        (adc.erase),
      .adc_tag          (adc.tag),
      .next_data        (next_data),
      .acq_flag         (acq_flag),
      .dec_valid        (dec.valid),
      .dec_x            (dec.x),
      .dec_y            (dec.y),
      .dec_erase        (dec.erase),
      .dec_tag          (dec.tag),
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
      .est_gain_load    (est.gain_load),
      .est_gain_value   (est.gain_value),
      .est_dd_ready     (est.dd_ready),
      .est_dd_settled   (est.dd_settled),
      .est_same_sector  (est.same_sector),
      .est_applied_code (est.applied_code),
      .est_gain_now     (est.gain_now)
  );

endmodule
