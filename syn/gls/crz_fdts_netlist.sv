// FDTS netlist behind the unit's own ports

module crz_fdts
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic               clk,
    input logic               rst_n,
          crz_cfg_if.unit     cfg,
          crz_sample_if.dst   eq,
          crz_decision_if.src dec
);

  crz_target_t [1:0] target;

  assign target[0] = cfg.bank[0].target;
  assign target[1] = cfg.bank[1].target;

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_fdts_syn u_netlist (
      .clk        (clk),
      .rst_n      (rst_n),
      .chan_rst   (cfg.chan_rst),
      .target     (target),
      .eq_valid   (eq.valid),
      .eq_data    (eq.data),
      .eq_erase   (eq.erase),
      .eq_tag     (eq.tag),
      .dec_valid  (dec.valid),
      .dec_x      (dec.x),
      .dec_y      (dec.y),
      .dec_erase  (dec.erase),
      .dec_tag    (dec.tag),
      .dec_restart(dec.restart)
  );

endmodule
