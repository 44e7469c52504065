// Acquisition estimator gain value netlist behind the sub-unit's own ports

module crz_loop_acq_gain
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
  import crz_loop_fit_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          chan_rst,
    input  logic                          start,
    input  logic        [    INDEX_W-1:0] index_now,
    input  logic                          coarse_found,
    input  logic                          give_up,
    input  logic                          fitting,
    input  logic                          verdict_accept,
    input  logic        [    INDEX_W-1:0] verdict_index,
    input  logic                          gain_steady,
    input  logic        [    INDEX_W-1:0] first_index,
    input  logic        [    INDEX_W-1:0] fit_end,
    input  logic        [      INDEX_W:0] fit_end_now,
    input  logic        [GAIN_CODE_W-1:0] window_gain,
    input  logic signed [   CORDIC_W-1:0] window_x,
    input  logic signed [   CORDIC_W-1:0] trim_x,
    input  logic        [            5:0] angle_high,
    input  logic                          window_rail,
    input  logic        [           12:0] acq_level,
    input  logic        [            2:0] acq_ripple,
    input  logic        [GAIN_CODE_W-1:0] gain_default,
    output logic                          gain_load,
    output logic        [GAIN_CODE_W-1:0] gain_value
);

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_loop_acq_gain_syn u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .chan_rst(chan_rst),
      .start(start),
      .index_now(index_now),
      .coarse_found(coarse_found),
      .give_up(give_up),
      .fitting(fitting),
      .verdict_accept(verdict_accept),
      .verdict_index(verdict_index),
      .gain_steady(gain_steady),
      .first_index(first_index),
      .fit_end(fit_end),
      .fit_end_now(fit_end_now),
      .window_gain(window_gain),
      .window_x(window_x),
      .trim_x(trim_x),
      .angle_high(angle_high),
      .window_rail(window_rail),
      .acq_level(acq_level),
      .acq_ripple(acq_ripple),
      .gain_default(gain_default),
      .gain_load(gain_load),
      .gain_value(gain_value)
  );

endmodule
