// Equalizer with flat ports for block layout

module crz_equalizer_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           chan_rst,
    input  logic                                           eq_adapt,
    input  crz_eq_param_t [                           1:0] eq_param,
    input  crz_target_t   [                           1:0] target,
    input  logic                                           fe_valid,
    input  logic          [              LANES-1:0][FE_W-1:0] fe_data,
    input  logic          [                    LANES-1:0] fe_erase,
    input  crz_tag_t                                       fe_tag,
    input  logic                                           dec_valid,
    input  logic          [                    LANES-1:0] dec_x,
    input  logic          [              LANES-1:0][EQ_W-1:0] dec_y,
    input  logic          [                    LANES-1:0] dec_erase,
    input  crz_tag_t                                       dec_tag,
    output logic                                           eq_valid,
    output logic          [              LANES-1:0][EQ_W-1:0] eq_data,
    output logic          [                    LANES-1:0] eq_erase,
    output crz_tag_t                                       eq_tag,
    output logic          [EQ_TAPS-1:0][EQ_TAP_W-1:0]      taps
);

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(FE_W)
  ) fe (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(EQ_W)
  ) eq (
      .clk(clk)
  );

  // Tie off the zone fields and controls that the equalizer does not read
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b]        = '0;
      cfg.bank[b].eq     = eq_param[b];
      cfg.bank[b].target = target[b];
    end
    cfg.glb          = '0;
    cfg.glb.eq_adapt = eq_adapt;
  end
  assign cfg.chan_rst = chan_rst;

  assign fe.valid     = fe_valid;
  assign fe.data      = fe_data;
  assign fe.erase     = fe_erase;
  assign fe.tag       = fe_tag;
  assign dec.valid    = dec_valid;
  assign dec.x        = dec_x;
  assign dec.y        = dec_y;
  assign dec.erase    = dec_erase;
  assign dec.tag      = dec_tag;

  crz_equalizer #(
      .LANES(LANES)
  ) u_equalizer (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .fe   (fe),
      .dec  (dec),
      .eq   (eq),
      .taps (taps)
  );

  assign eq_valid = eq.valid;
  assign eq_data  = eq.data;
  assign eq_erase = eq.erase;
  assign eq_tag   = eq.tag;

endmodule
