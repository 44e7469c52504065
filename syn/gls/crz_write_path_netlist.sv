// Write path netlist behind the unit's own ports

module crz_write_path
  import crz_pkg::*;
  import crz_write_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
           crz_cfg_if.unit                              cfg,
           crz_gate_if.dst                              gate,
           crz_axis_if.dst                              wr,
    output logic             [LANES-1:0]                wr_nrz,
    output logic             [LANES-1:0][PRECOMP_W-1:0] wr_precomp,
    output logic                                        wr_enable,
           crz_status_if.src                            status,
    output logic                                        release_bank_valid,
    output logic                                        release_bank,
    output logic                                        status_lost
);

  crz_wr_param_t [1:0] wr_param;

  assign wr_param[0] = cfg.bank[0].wr;
  assign wr_param[1] = cfg.bank[1].wr;

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_write_path_syn u_netlist (
      .clk               (clk),
      .rst_n             (rst_n),
      .chan_rst          (cfg.chan_rst),
      .precomp_enable    (cfg.glb.precomp_enable),
      .wr_param          (wr_param),
      .gate_gate         (gate.gate),
      .gate_start        (gate.start),
      .gate_ignore       (gate.ignore),
      .gate_ignore_result(gate.ignore_result),
      .gate_tag          (gate.tag),
      .gate_seq          (gate.seq),
      .wr_tvalid         (wr.tvalid),
      .wr_tready         (wr.tready),
      .wr_tdata          (wr.tdata),
      .wr_tlast          (wr.tlast),
      .wr_nrz            (wr_nrz),
      .wr_precomp        (wr_precomp),
      .wr_enable         (wr_enable),
      .status_valid      (status.valid),
      .status_ready      (status.ready),
      .status_status     (status.status),
      .release_bank_valid(release_bank_valid),
      .release_bank      (release_bank),
      .status_lost       (status_lost)
  );

endmodule
