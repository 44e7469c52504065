// Acquisition events from the format unit to the loops

interface crz_acq_if (
    input logic clk
);
  logic preamble;
  logic sync;
  logic sector_end;

  modport src(output preamble, output sync, output sector_end);
  modport dst(input preamble, input sync, input sector_end);
endinterface
