// Equalizer netlist behind the unit's own ports

module crz_equalizer
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
           crz_cfg_if.unit                                 cfg,
           crz_sample_if.dst                               fe,
           crz_decision_if.dst                             dec,
           crz_sample_if.src                               eq,
    output logic               [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps
);

  crz_eq_param_t [1:0] eq_param;
  crz_target_t [1:0] target;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign eq_param[b] = cfg.bank[b].eq;
    assign target[b]   = cfg.bank[b].target;
  end

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_equalizer_syn u_netlist (
      .clk      (clk),
      .rst_n    (rst_n),
      .chan_rst (cfg.chan_rst),
      .eq_adapt (cfg.glb.eq_adapt),
      .eq_param (eq_param),
      .target   (target),
      .fe_valid (fe.valid),
      .fe_data  (fe.data),
      .fe_erase (fe.erase),
      .fe_tag   (fe.tag),
      .dec_valid(dec.valid),
      .dec_x    (dec.x),
      .dec_y    (dec.y),
      .dec_erase(dec.erase),
      .dec_tag  (dec.tag),
      .eq_valid (eq.valid),
      .eq_data  (eq.data),
      .eq_erase (eq.erase),
      .eq_tag   (eq.tag),
      .taps     (taps)
  );

endmodule
