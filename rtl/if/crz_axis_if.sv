// AXI4-Stream link

interface crz_axis_if #(
    parameter int unsigned W = 32
) (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [W-1:0] tdata;
  logic         tlast;

  modport src(output tvalid, output tdata, output tlast, input tready);
  modport dst(input tvalid, input tdata, input tlast, output tready);
  modport mon(input tvalid, input tdata, input tlast, input tready);
endinterface
