// Timing recovery loop

module crz_timing_loop
  import crz_pkg::*;
#(
    // Lane count is fixed by the port widths until the closed loops are built
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANES = 8
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           crz_cfg_if.unit                        cfg,
           crz_decision_if.dst                    dec,
           crz_acq_if.dst                         acq,
    output logic               [PHASE_CODE_W-1:0] phase_code,
    output logic signed        [      FREQ_W-1:0] freq
);

  logic flush;
  logic load;
  logic [PHASE_CODE_W-1:0] phase;
  logic signed [FREQ_W-1:0] frequency;

  assign flush = !rst_n || cfg.chan_rst;

  // Load the zone frequency at each sector start unless the loops are frozen
  assign load  = dec.valid && dec.tag.start && dec.tag.retry != RETRY_FROZEN;

  always_ff @(posedge clk) begin
    if (flush) begin
      phase <= '0;
      frequency <= '0;
    end else if (load) begin
      frequency <= cfg.bank[dec.tag.bank].timing.freq_default;
    end
  end

  assign phase_code = phase;
  assign freq = frequency;

endmodule
