// APB4 completer port

interface crz_apb_if (
    input logic clk
);
  import crz_pkg::*;

  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  modport requester(
      output paddr, output psel, output penable, output pwrite, output pwdata, output pstrb,
      output pprot, input pready, input prdata, input pslverr
  );
  modport completer(
      input paddr, input psel, input penable, input pwrite, input pwdata, input pstrb,
      input pprot, output pready, output prdata, output pslverr
  );
  modport mon(
      input paddr, input psel, input penable, input pwrite, input pwdata, input pstrb,
      input pprot, input pready, input prdata, input pslverr
  );
endinterface
