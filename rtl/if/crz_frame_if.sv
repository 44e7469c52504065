// Framed sector samples into a soft detector

interface crz_frame_if #(
    parameter int unsigned LANES = 8
) (
    input logic clk
);
  import crz_pkg::*;

  logic                         valid;
  logic                         ready;
  logic                         first;
  logic                         last;
  logic [LANES-1:0][EQ_W-1:0]   y;
  logic [LANES-1:0]             erase;
  logic [LANES-1:0][LLR_W-1:0]  apriori;
  logic [1:0]                   llr_slot;
  crz_ctx_t                     ctx;

  modport src(
      output valid, output first, output last, output y, output erase, output apriori,
      output llr_slot, output ctx, input ready
  );
  modport dst(
      input valid, input first, input last, input y, input erase, input apriori,
      input llr_slot, input ctx, output ready
  );
  modport mon(
      input valid, input first, input last, input y, input erase, input apriori,
      input llr_slot, input ctx, input ready
  );
endinterface
