// Register block netlist behind the unit's own ports

module crz_control
  import crz_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
           crz_apb_if.completer      apb,
           crz_cfg_if.ctrl           cfg,
           crz_zone_ctl_if.ctrl      zone,
           crz_retain_if.ctrl        retain,
    input  crz_pkg::crz_loop_state_t loop_state,
    input  crz_pkg::crz_event_t      events,
           crz_status_if.mon         status,
    input  logic                     wr_status_lost,
    input  logic                     rd_status_lost,
    output logic                     irq
);

  crz_zone_t [1:0] bank;

  assign cfg.bank[0] = bank[0];
  assign cfg.bank[1] = bank[1];

  crz_control_syn u_netlist (
      .clk                  (clk),
      .rst_n                (rst_n),
      .paddr                (apb.paddr),
      .psel                 (apb.psel),
      .penable              (apb.penable),
      .pwrite               (apb.pwrite),
      .pwdata               (apb.pwdata),
      .pstrb                (apb.pstrb),
      .pprot                (apb.pprot),
      .pready               (apb.pready),
      .prdata               (apb.prdata),
      .pslverr              (apb.pslverr),
      .cfg_bank             (bank),
      .cfg_glb              (cfg.glb),
      .cfg_chan_rst         (cfg.chan_rst),
      .zone_active_bank     (zone.active_bank),
      .zone_active_zone     (zone.active_zone),
      .zone_pending_valid   (zone.pending_valid),
      .zone_pending_zone    (zone.pending_zone),
      .zone_pending_loading (zone.pending_loading),
      .zone_retry           (zone.retry),
      .zone_take            (zone.take),
      .zone_release_fmt     (zone.release_fmt),
      .zone_release_fmt_bank(zone.release_fmt_bank),
      .zone_release_wr      (zone.release_wr),
      .zone_release_wr_bank (zone.release_wr_bank),
      .retain_release_cmd   (retain.release_cmd),
      .retain_redecode_cmd  (retain.redecode_cmd),
      .retain_redecode_seq  (retain.redecode_seq),
      .retain_redecode_bank (retain.redecode_bank),
      .retain_redecode_zone (retain.redecode_zone),
      .retain_redecode_retry(retain.redecode_retry),
      .retain_retained      (retain.retained),
      .retain_retained_seq  (retain.retained_seq),
      .retain_busy          (retain.busy),
      .retain_refused       (retain.refused),
      .loop_state           (loop_state),
      .events               (events),
      .status_valid         (status.valid),
      .status_word          (status.status),
      .status_ready         (status.ready),
      .wr_status_lost       (wr_status_lost),
      .rd_status_lost       (rd_status_lost),
      .irq                  (irq)
  );

endmodule
