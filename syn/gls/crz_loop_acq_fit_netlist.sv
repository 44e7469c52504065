// Acquisition estimator phase and frequency fit netlist behind the sub-unit's own ports

module crz_loop_acq_fit
  import crz_pkg::*;
  import crz_loop_acq_pkg::*;
  import crz_loop_fit_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               chan_rst,
    input  logic                               start,
    input  logic                               coarse_found,
    input  logic                               fitting,
    input  logic                               clock_flag,
    input  logic        [INDEX_W-1:0]          index_last,
    input  logic        [INDEX_W-1:0]          first_index,
    input  logic        [INDEX_W-1:0]          fit_end,
    input  logic        [INDEX_W-1:0]          verdict_index,
    input  logic        [        1:0][F_W-1:0] bank_frequency,
    input  logic                               start_bank,
    input  logic signed [    F_W-1:0]          sector_frequency,
    input  logic signed [       19:0]          first_phase,
    input  logic signed [   NU_W-1:0]          stage_d_nu,
    input  logic                               stage_d_like,
    input  logic signed [PHASE_W-1:0]          stage_d_base,
    input  logic signed [    Q_W-1:0]          stage_d_guess,
    output logic signed [PHASE_W-1:0]          estimate_prev,
    output logic                               fit,
    output logic        [       19:0]          fit_target,
    output logic                               freq_load,
    output logic        [       15:0]          freq_value
);

  // The netlist is synthesized for one lane count, and the ports do not fit any other
  crz_loop_acq_fit_syn u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .chan_rst(chan_rst),
      .start(start),
      .coarse_found(coarse_found),
      .fitting(fitting),
      .clock_flag(clock_flag),
      .index_last(index_last),
      .first_index(first_index),
      .fit_end(fit_end),
      .verdict_index(verdict_index),
      .bank_frequency(bank_frequency),
      .start_bank(start_bank),
      .sector_frequency(sector_frequency),
      .first_phase(first_phase),
      .stage_d_nu(stage_d_nu),
      .stage_d_like(stage_d_like),
      .stage_d_base(stage_d_base),
      .stage_d_guess(stage_d_guess),
      .estimate_prev(estimate_prev),
      .fit(fit),
      .fit_target(fit_target),
      .freq_load(freq_load),
      .freq_value(freq_value)
  );

endmodule
