// Sector descriptors in sector order, and output slot release

interface crz_desc_if (
    input logic clk
);
  import crz_pkg::*;

  logic      valid;
  logic      ready;
  crz_desc_t desc;
  logic      free_valid;
  logic      free_slot;

  modport mgr(output valid, output desc, input ready, input free_valid, input free_slot);
  modport out(input valid, input desc, output ready, output free_valid, output free_slot);
endinterface
