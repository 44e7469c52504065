// Retained-sector commands and state

interface crz_retain_if (
    input logic clk
);
  import crz_pkg::*;

  logic             release_cmd;
  logic             redecode_cmd;
  logic [SEQ_W-1:0] redecode_seq;
  logic             retained;
  logic [SEQ_W-1:0] retained_seq;
  logic             busy;
  logic             refused;

  modport ctrl(
      output release_cmd, output redecode_cmd, output redecode_seq, input retained,
      input retained_seq, input busy, input refused
  );
  modport mgr(
      input release_cmd, input redecode_cmd, input redecode_seq, output retained,
      output retained_seq, output busy, output refused
  );
endinterface
