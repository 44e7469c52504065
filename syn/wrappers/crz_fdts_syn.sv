// FDTS/DF with flat ports for block layout

module crz_fdts_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       chan_rst,
    input  crz_target_t [1:0]          target,
    input  logic                       eq_valid,
    input  logic [LANES-1:0][EQ_W-1:0] eq_data,
    input  logic [LANES-1:0]           eq_erase,
    input  crz_tag_t                   eq_tag,
    output logic                       dec_valid,
    output logic [LANES-1:0]           dec_x,
    output logic [LANES-1:0][EQ_W-1:0] dec_y,
    output logic [LANES-1:0]           dec_erase,
    output crz_tag_t                   dec_tag,
    output logic                       dec_restart
);

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(.LANES(LANES), .W(EQ_W)) eq (.clk(clk));
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));

  // Tie off everything but the target
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b]        = '0;
      cfg.bank[b].target = target[b];
    end
  end
  assign cfg.glb      = '0;
  assign cfg.chan_rst = chan_rst;

  assign eq.valid = eq_valid;
  assign eq.data  = eq_data;
  assign eq.erase = eq_erase;
  assign eq.tag   = eq_tag;

  crz_fdts #(
      .LANES(LANES)
  ) u_fdts (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .eq   (eq),
      .dec  (dec)
  );

  assign dec_valid   = dec.valid;
  assign dec_x       = dec.x;
  assign dec_y       = dec.y;
  assign dec_erase   = dec.erase;
  assign dec_tag     = dec.tag;
  assign dec_restart = dec.restart;

endmodule
