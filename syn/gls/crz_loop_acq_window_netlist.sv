// Acquisition estimator window sums and CORDIC netlist behind the sub-unit's own ports

module crz_loop_acq_window
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     chan_rst,
    input  logic        [      LANES-1:0][ADC_W-1:0] next_data,
    input  logic        [      LANES-1:0]            acq_flag,
    input  logic                                     adc_valid,
    input  logic                                     adc_erase,
    input  logic        [  APPLIED_W-1:0]            applied_code,
    input  logic        [GAIN_CODE_W-1:0]            gain_now,
    output logic signed [      SUM_W-1:0]            window_i,
    output logic signed [      SUM_W-1:0]            window_q,
    output logic                                     window_like,
    output logic                                     window_shaped,
    output logic                                     window_nearly_shaped,
    output logic signed [                3:0]        window_turn,
    output logic                                     window_flagged,
    output logic                                     window_balanced,
    output logic                                     window_clocks_like,
    output logic                                     window_lead_like,
    output logic                                     gain_steady,
    output logic                                     clock_flag,
    output logic signed [        U_W-1:0]            window_mean,
    output logic        [GAIN_CODE_W-1:0]            window_gain,
    output logic        [    ANGLE_W-3:0]            window_angle,
    output logic signed [   CORDIC_W-1:0]            window_x,
    output logic signed [   CORDIC_W-1:0]            trim_x,
    output logic                                     window_rail
);

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_loop_acq_window_syn u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .chan_rst(chan_rst),
      .next_data(next_data),
      .acq_flag(acq_flag),
      .adc_valid(adc_valid),
      .adc_erase(adc_erase),
      .applied_code(applied_code),
      .gain_now(gain_now),
      .window_i(window_i),
      .window_q(window_q),
      .window_like(window_like),
      .window_shaped(window_shaped),
      .window_nearly_shaped(window_nearly_shaped),
      .window_turn(window_turn),
      .window_flagged(window_flagged),
      .window_balanced(window_balanced),
      .window_clocks_like(window_clocks_like),
      .window_lead_like(window_lead_like),
      .gain_steady(gain_steady),
      .clock_flag(clock_flag),
      .window_mean(window_mean),
      .window_gain(window_gain),
      .window_angle(window_angle),
      .window_x(window_x),
      .trim_x(trim_x),
      .window_rail(window_rail)
  );

endmodule
