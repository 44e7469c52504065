// Acquisition estimator second fit pass with flat ports for block layout

module crz_loop_acq_refit_syn
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
  import crz_loop_fit_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    chan_rst,
    input  logic                                    start,
    input  logic                                    start_frozen,
    input  logic                                    coarse_found,
    input  logic                                    fitting,
    input  logic                                    clock_flag,
    input  logic        [     LANES-1:0][ADC_W-1:0] next_data,
    input  logic        [   INDEX_W-1:0]            index_last,
    input  logic        [   INDEX_W-1:0]            first_index,
    input  logic        [   INDEX_W-1:0]            fit_end,
    input  logic        [ APPLIED_W-1:0]            applied_code,
    input  logic signed [       F_W-1:0]            sector_frequency,
    input  logic signed [          19:0]            first_phase,
    input  logic signed [      NU_W-1:0]            stage_d_nu,
    input  logic                                    stage_d_like,
    input  logic signed [   PHASE_W-1:0]            stage_d_base,
    output logic                                    refit_load,
    output logic        [          15:0]            refit_value
);

  crz_loop_acq_refit #(
      .LANES(LANES)
  ) u_loop_acq_refit (
      .clk(clk),
      .rst_n(rst_n),
      .chan_rst(chan_rst),
      .start(start),
      .start_frozen(start_frozen),
      .coarse_found(coarse_found),
      .fitting(fitting),
      .clock_flag(clock_flag),
      .next_data(next_data),
      .index_last(index_last),
      .first_index(first_index),
      .fit_end(fit_end),
      .applied_code(applied_code),
      .sector_frequency(sector_frequency),
      .first_phase(first_phase),
      .stage_d_nu(stage_d_nu),
      .stage_d_like(stage_d_like),
      .stage_d_base(stage_d_base),
      .refit_load(refit_load),
      .refit_value(refit_value)
  );

endmodule
