// Write path with flat ports for block layout

module crz_write_path_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             chan_rst,
    input  logic                                             precomp_enable,
    input  crz_wr_param_t [                            1:0]  wr_param,
    input  logic                                             gate_gate,
    input  logic                                             gate_start,
    input  logic                                             gate_ignore,
    input  crz_result_e                                      gate_ignore_result,
    input  crz_tag_t                                         gate_tag,
    input  logic          [                       SEQ_W-1:0] gate_seq,
    input  logic                                             wr_tvalid,
    output logic                                             wr_tready,
    input  logic          [                       AXI_W-1:0] wr_tdata,
    input  logic                                             wr_tlast,
    output logic          [                       LANES-1:0] wr_nrz,
    output logic          [           LANES-1:0][PRECOMP_W-1:0] wr_precomp,
    output logic                                             wr_enable,
    output logic                                             status_valid,
    input  logic                                             status_ready,
    output crz_status_t                                      status_status,
    output logic                                             release_bank_valid,
    output logic                                             release_bank,
    output logic                                             status_lost
);

  crz_cfg_if cfg (.clk(clk));
  crz_gate_if gate (.clk(clk));
  crz_axis_if #(.W(AXI_W)) wr (.clk(clk));
  crz_status_if status (.clk(clk));

  // Tie off the zone fields and controls that the write path does not read
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b]    = '0;
      cfg.bank[b].wr = wr_param[b];
    end
    cfg.glb                = '0;
    cfg.glb.precomp_enable = precomp_enable;
  end
  assign cfg.chan_rst       = chan_rst;

  assign gate.gate          = gate_gate;
  assign gate.start         = gate_start;
  assign gate.ignore        = gate_ignore;
  assign gate.ignore_result = gate_ignore_result;
  assign gate.tag           = gate_tag;
  assign gate.seq           = gate_seq;
  assign wr.tvalid          = wr_tvalid;
  assign wr.tdata           = wr_tdata;
  assign wr.tlast           = wr_tlast;
  assign status.ready       = status_ready;

  crz_write_path #(
      .LANES(LANES)
  ) u_write_path (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (gate),
      .wr                (wr),
      .wr_nrz            (wr_nrz),
      .wr_precomp        (wr_precomp),
      .wr_enable         (wr_enable),
      .status            (status),
      .release_bank_valid(release_bank_valid),
      .release_bank      (release_bank),
      .status_lost       (status_lost)
  );

  assign wr_tready     = wr.tready;
  assign status_valid  = status.valid;
  assign status_status = status.status;

endmodule
