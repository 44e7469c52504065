// Sample stream between live units

interface crz_sample_if #(
    parameter int unsigned LANES = 8,
    parameter int unsigned W = 8
) (
    input logic clk
);
  import crz_pkg::*;

  logic                      valid;
  logic [LANES-1:0][W-1:0]   data;
  logic [LANES-1:0]          erase;
  crz_tag_t                  tag;

  modport src(output valid, output data, output erase, output tag);
  modport dst(input valid, input data, input erase, input tag);
  modport mon(input valid, input data, input erase, input tag);
endinterface
