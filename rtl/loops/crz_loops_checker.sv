// Gain and timing code checker

module crz_loops_checker
  import crz_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    chan_rst,
    input logic [PHASE_CODE_W-1:0] phase_code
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

  // The phase code never moves more than PHASE_STEP_MAX codes in one clock
  assert property (@(posedge clk) !settled || !rst_n || chan_rst
                   || phase_step <= PHASE_CODE_W'(PHASE_STEP_MAX)
                   || phase_back <= PHASE_CODE_W'(PHASE_STEP_MAX));

endmodule

`ifndef SYNTHESIS
bind crz_timing_loop crz_loops_checker u_loops_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .chan_rst  (cfg.chan_rst),
    .phase_code(phase_code)
);
`endif
