// Acquisition estimator fit reference with flat ports for block layout

module crz_loop_acq_reference_syn
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
  import crz_loop_fit_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     chan_rst,
    input  logic                                     start,
    input  logic                                     coarse_found,
    input  logic        [      LANES-1:0][ADC_W-1:0] next_data,
    input  logic        [    INDEX_W-1:0]            index_last,
    input  logic        [    INDEX_W-1:0]            first_index,
    input  logic signed [        F_W-1:0]            sector_frequency,
    input  logic        [  APPLIED_W-1:0]            applied_code,
    input  logic        [GAIN_CODE_W-1:0]            gain_now,
    input  logic signed [      SUM_W-1:0]            window_i,
    input  logic signed [      SUM_W-1:0]            window_q,
    input  logic signed [        U_W-1:0]            window_mean,
    input  logic        [GAIN_CODE_W-1:0]            window_gain,
    input  logic        [    ANGLE_W-3:0]            window_angle,
    input  logic signed [    PHASE_W-1:0]            estimate_prev,
    output logic signed [           19:0]            first_phase,
    output logic signed [       NU_W-1:0]            stage_d_nu,
    output logic                                     stage_d_like,
    output logic signed [    PHASE_W-1:0]            stage_d_base,
    output logic signed [        Q_W-1:0]            stage_d_guess
);

  crz_loop_acq_reference #(
      .LANES(LANES)
  ) u_loop_acq_reference (
      .clk(clk),
      .rst_n(rst_n),
      .chan_rst(chan_rst),
      .start(start),
      .coarse_found(coarse_found),
      .next_data(next_data),
      .index_last(index_last),
      .first_index(first_index),
      .sector_frequency(sector_frequency),
      .applied_code(applied_code),
      .gain_now(gain_now),
      .window_i(window_i),
      .window_q(window_q),
      .window_mean(window_mean),
      .window_gain(window_gain),
      .window_angle(window_angle),
      .estimate_prev(estimate_prev),
      .first_phase(first_phase),
      .stage_d_nu(stage_d_nu),
      .stage_d_like(stage_d_like),
      .stage_d_base(stage_d_base),
      .stage_d_guess(stage_d_guess)
  );

endmodule
