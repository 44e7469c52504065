// Sector status transfers

interface crz_status_if (
    input logic clk
);
  import crz_pkg::*;

  logic        valid;
  logic        ready;
  crz_status_t status;

  modport src(output valid, output status, input ready);
  modport dst(input valid, input status, output ready);
  modport mon(input valid, input status, input ready);
endinterface
