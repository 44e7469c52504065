// Channel LLRs in bit order from a soft detector

interface crz_llr_if #(
    parameter int unsigned LANES = 8
) (
    input logic clk
);
  import crz_pkg::*;

  logic                         valid;
  logic                         first;
  logic                         last;
  logic [LANES-1:0][LLR_W-1:0]  llr;
  logic [1:0]                   llr_slot;

  modport src(output valid, output first, output last, output llr, output llr_slot);
  modport dst(input valid, input first, input last, input llr, input llr_slot);
  modport mon(input valid, input first, input last, input llr, input llr_slot);
endinterface
