// Format unit netlist behind the unit's own ports

module crz_format #(
    parameter int unsigned LANES = 8
) (
    input  logic               clk,
    input  logic               rst_n,
           crz_cfg_if.unit     cfg,
           crz_gate_if.dst     gate,
           crz_decision_if.dst dec,
           crz_acq_if.src      acq,
           crz_frame_if.src    frame,
           crz_fmt_mgr_if.fmt  mgr,
    output logic               release_bank_valid,
    output logic               release_bank
);
  import crz_pkg::*;

  crz_fmt_param_t [1:0] fmt_param;
  crz_target_t [1:0] target;
  crz_sd_param_t [1:0] sd_param;
  crz_dec_param_t [1:0] dec_param;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign fmt_param[b] = cfg.bank[b].fmt;
    assign target[b]    = cfg.bank[b].target;
    assign sd_param[b]  = cfg.bank[b].sd;
    assign dec_param[b] = cfg.bank[b].dec;
  end

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_format_syn u_netlist (
      .clk                (clk),
      .rst_n              (rst_n),
      .chan_rst           (cfg.chan_rst),
      .fmt_param          (fmt_param),
      .target             (target),
      .sd_param           (sd_param),
      .dec_param          (dec_param),
      .gate_gate          (gate.gate),
      .gate_start         (gate.start),
      .gate_ignore        (gate.ignore),
      .gate_ignore_result (gate.ignore_result),
      .gate_tag           (gate.tag),
      .gate_seq           (gate.seq),
      .dec_valid          (dec.valid),
      .dec_x              (dec.x),
      .dec_y              (dec.y),
      .dec_erase          (dec.erase),
      .dec_tag            (dec.tag),
      .dec_restart        (dec.restart),
      .acq_preamble       (acq.preamble),
      .acq_sync           (acq.sync),
      .acq_sector_end     (acq.sector_end),
      .frame_valid        (frame.valid),
      .frame_ready        (frame.ready),
      .frame_first        (frame.first),
      .frame_last         (frame.last),
      .frame_y            (frame.y),
      .frame_erase        (frame.erase),
      .frame_apriori      (frame.apriori),
      .frame_llr_slot     (frame.llr_slot),
      .frame_ctx          (frame.ctx),
      .mgr_alloc_req      (mgr.alloc_req),
      .mgr_alloc_ack      (mgr.alloc_ack),
      .mgr_alloc_ok       (mgr.alloc_ok),
      .mgr_alloc_llr_slot (mgr.alloc_llr_slot),
      .mgr_rec_valid      (mgr.rec_valid),
      .mgr_rec_seq        (mgr.rec_seq),
      .mgr_rec_zone       (mgr.rec_zone),
      .mgr_rec_result     (mgr.rec_result),
      .mgr_rec_captured   (mgr.rec_captured),
      .mgr_rec_has_data   (mgr.rec_has_data),
      .mgr_rec_erased_bits(mgr.rec_erased_bits),
      .mgr_rec_range_count(mgr.rec_range_count),
      .mgr_rec_ranges     (mgr.rec_ranges),
      .release_bank_valid (release_bank_valid),
      .release_bank       (release_bank)
  );

endmodule
