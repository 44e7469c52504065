// Column write of decoder results (hard decisions or extrinsic LLRs)

interface crz_col_wr_if #(
    parameter int unsigned W = 1,
    parameter int unsigned Z = crz_pkg::LDPC_Z
) (
    input logic clk
);
  import crz_pkg::*;

  logic                         valid;
  logic                         slot;
  logic [LDPC_COL_W-1:0]        col;
  logic [         Z-1:0][W-1:0] data;

  modport src(output valid, output slot, output col, output data);
  modport dst(input valid, input slot, input col, input data);
endinterface
