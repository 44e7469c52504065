// Gain and timing loop checker

module crz_loops_checker
  import crz_pkg::*;
#(
    parameter int unsigned STATE_W  = 24,
    parameter int unsigned STEP_MAX = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           chan_rst,
    input logic        [PHASE_CODE_W-1:0] phase_code,
    input logic signed [      FREQ_W-1:0] freq,
    input logic        [     STATE_W-1:0] integrator,
    input logic                           hold,
    input logic                           update,
    input logic                           excused
);

  logic [PHASE_CODE_W-1:0] previous_phase;
  logic [PHASE_CODE_W-1:0] phase_step;
  logic [PHASE_CODE_W-1:0] phase_back;
  logic settled;

  always_ff @(posedge clk) begin
    previous_phase <= phase_code;
    settled <= rst_n && !chan_rst;
  end

  assign phase_step = phase_code - previous_phase;
  assign phase_back = previous_phase - phase_code;

  // The gain loop binds constant phase and frequency, so these two hold trivially there
  assert property (@(posedge clk) !settled || !rst_n || chan_rst
                   || phase_step <= PHASE_CODE_W'(STEP_MAX)
                   || phase_back <= PHASE_CODE_W'(STEP_MAX));

  assert property (@(posedge clk) !rst_n
                   || (freq >= -FREQ_W'(2 ** 15) && freq <= FREQ_W'(2 ** 15 - 1)));

  // A hold never updates the integrator
  assert property (@(posedge clk) !(rst_n && hold && update));

  // The integrator changes only through an update, a start or an acquisition load
  assert property (@(posedge clk) disable iff (!rst_n || chan_rst)
                   !update && !excused |=> integrator == $past(
      integrator
  ));

endmodule

`ifndef SYNTHESIS
bind crz_timing_loop crz_loops_checker #(
    .STATE_W (24),
    .STEP_MAX(PHASE_STEP_MAX)
) u_loops_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .chan_rst  (cfg.chan_rst),
    .phase_code(phase_code),
    .freq      (freq),
    .integrator(integrator),
    .hold      (term_hold),
    .update    (apply),
    .excused   (est.start || est.freq_load)
);

bind crz_gain_loop crz_loops_checker #(
    .STATE_W(20)
) u_loops_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .chan_rst  (cfg.chan_rst),
    .phase_code('0),
    .freq      ('0),
    .integrator(accumulator),
    .hold      (term_hold),
    .update    (apply),
    .excused   (est.start || est.gain_load)
);
`endif
