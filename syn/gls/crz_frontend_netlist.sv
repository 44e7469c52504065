// Front end netlist behind the unit's own ports

module crz_frontend
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
           crz_cfg_if.unit                 cfg,
           crz_sample_if.dst               adc,
           crz_decision_if.dst             dec,
           crz_sample_if.src               fe,
    output logic                           ta_flag,
    output logic               [LANES-1:0] acq_flag,
    output crz_event_t                     events,
    output logic signed        [      7:0] dc_offset
);

  crz_fe_param_t [1:0] fe_param;
  crz_target_t [1:0] target;
  logic [1:0][EQ_TAPS-1:0][EQ_TAP_W-1:0] factory_taps;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign fe_param[b]     = cfg.bank[b].fe;
    assign target[b]       = cfg.bank[b].target;
    assign factory_taps[b] = cfg.bank[b].eq.taps;
  end

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_frontend_syn u_netlist (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_rst    (cfg.chan_rst),
      .dc_freeze   (cfg.glb.dc_freeze),
      .fe_param    (fe_param),
      .target      (target),
      .factory_taps(factory_taps),
      .adc_valid   (adc.valid),
      .adc_data    (adc.data),
      .adc_erase   (adc.erase),
      .adc_tag     (adc.tag),
      .dec_valid   (dec.valid),
      .dec_x       (dec.x),
      .dec_y       (dec.y),
      .dec_erase   (dec.erase),
      .dec_tag     (dec.tag),
      .dec_restart (dec.restart),
      .fe_valid    (fe.valid),
      .fe_data     (fe.data),
      .fe_erase    (fe.erase),
      .fe_tag      (fe.tag),
      .ta_flag     (ta_flag),
      .acq_flag    (acq_flag),
      .events      (events),
      .dc_offset   (dc_offset)
  );

endmodule
