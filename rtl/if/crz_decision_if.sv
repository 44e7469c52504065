// FDTS decisions with their aligned equalized samples

interface crz_decision_if #(
    parameter int unsigned LANES = 8
) (
    input logic clk
);
  import crz_pkg::*;

  logic                        valid;
  logic [LANES-1:0]            x;
  logic [LANES-1:0][EQ_W-1:0]  y;
  logic [LANES-1:0]            erase;
  crz_tag_t                    tag;
  logic                        restart;

  modport src(output valid, output x, output y, output erase, output tag, output restart);
  modport dst(input valid, input x, input y, input erase, input tag, input restart);
  modport mon(input valid, input x, input y, input erase, input tag, input restart);
endinterface
