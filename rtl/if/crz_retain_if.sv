// Retained-sector commands and state

interface crz_retain_if (
    input logic clk
);
  import crz_pkg::*;

  logic              release_cmd;
  logic              redecode_cmd;
  logic [ SEQ_W-1:0] redecode_seq;
  logic              redecode_bank;
  logic [ZONE_W-1:0] redecode_zone;
  crz_retry_e        redecode_retry;
  logic              retained;
  logic [ SEQ_W-1:0] retained_seq;
  logic              busy;
  logic              refused;

  modport ctrl(
      output release_cmd,
      output redecode_cmd,
      output redecode_seq,
      output redecode_bank,
      output redecode_zone,
      output redecode_retry,
      input retained,
      input retained_seq,
      input busy,
      input refused
  );
  modport mgr(
      input release_cmd,
      input redecode_cmd,
      input redecode_seq,
      input redecode_bank,
      input redecode_zone,
      input redecode_retry,
      output retained,
      output retained_seq,
      output busy,
      output refused
  );
endinterface
