// Column read port of the channel LLR buffer

interface crz_llr_rd_if #(
    parameter int unsigned Z = crz_pkg::LDPC_Z
) (
    input logic clk
);
  import crz_pkg::*;

  logic                             en;
  logic [           1:0]            slot;
  logic [LDPC_COL_W-1:0]            col;
  logic [         Z-1:0][LLR_W-1:0] data;

  modport req(output en, output slot, output col, input data);
  modport rsp(input en, input slot, input col, output data);
endinterface
