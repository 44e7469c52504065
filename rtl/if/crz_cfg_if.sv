// Zone banks and global controls from the register block

interface crz_cfg_if (
    input logic clk
);
  import crz_pkg::*;

  crz_zone_t   bank[2];
  crz_global_t glb;
  logic        chan_rst;

  modport ctrl(output bank, output glb, output chan_rst);
  modport unit(input bank, input glb, input chan_rst);
endinterface
