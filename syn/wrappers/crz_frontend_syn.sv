// Front end with flat ports for block layout

module crz_frontend_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       chan_rst,
    input  logic                                       dc_freeze,
    input  crz_fe_param_t [                       1:0] fe_param,
    input  crz_target_t   [                       1:0] target,
    input  logic          [1:0][EQ_TAPS-1:0][EQ_TAP_W-1:0] factory_taps,
    input  logic                                       adc_valid,
    input  logic          [           LANES-1:0][ADC_W-1:0] adc_data,
    input  logic          [                 LANES-1:0] adc_erase,
    input  crz_tag_t                                   adc_tag,
    input  logic                                       dec_valid,
    input  logic          [                 LANES-1:0] dec_x,
    input  logic          [            LANES-1:0][EQ_W-1:0] dec_y,
    input  logic          [                 LANES-1:0] dec_erase,
    input  crz_tag_t                                   dec_tag,
    input  logic                                       dec_restart,
    output logic                                       fe_valid,
    output logic          [            LANES-1:0][FE_W-1:0] fe_data,
    output logic          [                 LANES-1:0] fe_erase,
    output crz_tag_t                                   fe_tag,
    output logic                                       ta_flag,
    output logic          [                 LANES-1:0] acq_flag,
    output crz_event_t                                 events,
    output logic signed   [                       7:0] dc_offset
);

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(ADC_W)
  ) adc (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(FE_W)
  ) fe (
      .clk(clk)
  );

  // Tie off the zone fields and controls that the front end does not read
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b]         = '0;
      cfg.bank[b].fe      = fe_param[b];
      cfg.bank[b].target  = target[b];
      cfg.bank[b].eq.taps = factory_taps[b];
    end
    cfg.glb           = '0;
    cfg.glb.dc_freeze = dc_freeze;
  end
  assign cfg.chan_rst = chan_rst;

  assign adc.valid = adc_valid;
  assign adc.data  = adc_data;
  assign adc.erase = adc_erase;
  assign adc.tag   = adc_tag;

  assign dec.valid = dec_valid;
  assign dec.x     = dec_x;
  assign dec.y     = dec_y;
  assign dec.erase = dec_erase;
  assign dec.tag   = dec_tag;
  assign dec.restart = dec_restart;

  crz_frontend #(
      .LANES(LANES)
  ) u_frontend (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .adc      (adc),
      .dec      (dec),
      .fe       (fe),
      .ta_flag  (ta_flag),
      .acq_flag (acq_flag),
      .events   (events),
      .dc_offset(dc_offset)
  );

  assign fe_valid = fe.valid;
  assign fe_data  = fe.data;
  assign fe_erase = fe.erase;
  assign fe_tag   = fe.tag;

endmodule
