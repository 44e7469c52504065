// Gain loop netlist behind the unit's own ports

module crz_gain_loop
  import crz_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           crz_cfg_if.unit                        cfg,
           crz_acq_est_if.gain                    est,
           crz_loop_err_if.gain                   err,
    input  logic                                  sample_valid,
    input  logic                                  next_bank,
    input  crz_retry_e                            next_retry,
    output logic                [GAIN_CODE_W-1:0] gain_code
);

  crz_gain_loop_syn u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_rst        (cfg.chan_rst),
      .gain_freeze     (cfg.glb.gain_freeze),
      .est_start       (est.start),
      .est_start_frozen(est.start_frozen),
      .est_start_bank  (est.start_bank),
      .est_gain_load   (est.gain_load),
      .est_gain_value  (est.gain_value),
      .est_same_sector (est.same_sector),
      .est_gain_now    (est.gain_now),
      .err_update      (err.update),
      .err_hold        (err.hold),
      .err_gain_error  (err.gain_error),
      .err_gain_shift  (err.gain_shift),
      .sample_valid    (sample_valid),
      .next_bank       (next_bank),
      .next_retry      (next_retry),
      .gain_default_0  (cfg.bank[0].gain.gain_default),
      .gain_default_1  (cfg.bank[1].gain.gain_default),
      .gain_code       (gain_code)
  );

endmodule
