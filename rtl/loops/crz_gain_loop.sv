// VGA gain loop

module crz_gain_loop
  import crz_pkg::*;
#(
    // Lane count is fixed by the port widths until the closed loops are built
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANES = 8
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           crz_cfg_if.unit                       cfg,
           crz_decision_if.dst                   dec,
           crz_acq_if.dst                        acq,
    output logic               [GAIN_CODE_W-1:0] gain_code
);

  logic flush;
  logic load;
  logic [GAIN_CODE_W-1:0] code;

  assign flush = !rst_n || cfg.chan_rst;

  // Start each sector from the zone default unless the loops are frozen
  assign load  = dec.valid && dec.tag.start && dec.tag.retry != RETRY_FROZEN;

  always_ff @(posedge clk) begin
    if (flush) code <= GAIN_CODE_NOMINAL;
    else if (load) code <= cfg.bank[dec.tag.bank].gain.gain_default;
  end

  assign gain_code = code;

endmodule
