// Qualified gate for one direction

interface crz_gate_if (
    input logic clk
);
  import crz_pkg::*;

  logic        gate;
  logic        start;
  logic        ignore;
  crz_result_e ignore_result;
  crz_tag_t    tag;
  logic [SEQ_W-1:0] seq;

  modport src(
      output gate, output start, output ignore, output ignore_result, output tag, output seq
  );
  modport dst(
      input gate, input start, input ignore, input ignore_result, input tag, input seq
  );
endinterface
