// Acquisition estimator with flat ports for block layout

module crz_loop_acq_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     chan_rst,
    input  crz_gain_param_t   [      1:0]            gain,
    input  crz_timing_param_t [      1:0]            timing,
    input  logic                                     adc_valid,
    input  logic              [LANES-1:0][ADC_W-1:0] adc_data,
    input  logic              [LANES-1:0]            adc_erase,
    input  crz_tag_t                                 adc_tag,
    input  logic              [LANES-1:0][ADC_W-1:0] next_data,
    input  logic              [LANES-1:0]            acq_flag,
    input  logic                                     dec_valid,
    input  logic              [LANES-1:0]            dec_x,
    input  logic              [LANES-1:0][ EQ_W-1:0] dec_y,
    input  logic              [LANES-1:0]            dec_erase,
    input  crz_tag_t                                 dec_tag,
    output logic                                     est_start,
    output logic                                     est_start_bank,
    output logic                                     est_start_frozen,
    output logic                                     est_sector_frozen,
    output logic                                     est_coarse_step,
    output logic                  [           3:0]   est_coarse_turn,
    output logic                                     est_fit,
    output logic              [     19:0]            est_fit_target,
    output logic                                     est_freq_load,
    output logic              [     15:0]            est_freq_value,
    output logic                                     est_gain_load,
    output logic              [      7:0]            est_gain_value,
    output logic                                     est_dd_ready,
    output logic                                     est_dd_settled,
    output logic                                     est_same_sector,
    input  logic              [     12:0]            est_applied_code,
    input  logic              [      7:0]            est_gain_now
);

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(ADC_W)
  ) adc (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_est_if est (.clk(clk));

  // Tie off everything but the loop parameters
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b]        = '0;
      cfg.bank[b].gain   = gain[b];
      cfg.bank[b].timing = timing[b];
    end
  end
  assign cfg.glb          = '0;
  assign cfg.chan_rst     = chan_rst;

  assign adc.valid        = adc_valid;
  assign adc.data         = adc_data;
  assign adc.erase        = adc_erase;
  assign adc.tag          = adc_tag;

  assign dec.valid        = dec_valid;
  assign dec.x            = dec_x;
  assign dec.y            = dec_y;
  assign dec.erase        = dec_erase;
  assign dec.tag          = dec_tag;

  assign est.applied_code = est_applied_code;
  assign est.gain_now     = est_gain_now;

  crz_loop_acq #(
      .LANES(LANES)
  ) u_loop_acq (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .adc      (adc),
      .next_data(next_data),
      .acq_flag (acq_flag),
      .dec      (dec),
      .est      (est)
  );

  assign est_start         = est.start;
  assign est_start_bank    = est.start_bank;
  assign est_start_frozen  = est.start_frozen;
  assign est_sector_frozen = est.sector_frozen;
  assign est_coarse_step   = est.coarse_step;
  assign est_coarse_turn   = est.coarse_turn;
  assign est_fit           = est.fit;
  assign est_fit_target    = est.fit_target;
  assign est_freq_load     = est.freq_load;
  assign est_freq_value    = est.freq_value;
  assign est_gain_load     = est.gain_load;
  assign est_gain_value    = est.gain_value;
  assign est_dd_ready      = est.dd_ready;
  assign est_dd_settled    = est.dd_settled;
  assign est_same_sector   = est.same_sector;

endmodule
