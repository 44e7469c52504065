// Zone bank hand-over between the register block, the gates and the live units

interface crz_zone_ctl_if (
    input logic clk
);
  import crz_pkg::*;

  logic              active_bank;
  logic [ZONE_W-1:0] active_zone;
  logic              pending_valid;
  logic [ZONE_W-1:0] pending_zone;
  logic              pending_loading;
  crz_retry_e        retry;
  logic              take;
  logic              release_fmt;
  logic              release_fmt_bank;
  logic              release_wr;
  logic              release_wr_bank;

  modport ctrl(
      output active_bank, output active_zone, output pending_valid, output pending_zone,
      output pending_loading, output retry, input take, input release_fmt,
      input release_fmt_bank, input release_wr, input release_wr_bank
  );
  modport gate(
      input active_bank, input active_zone, input pending_valid, input pending_zone,
      input pending_loading, input retry, output take
  );
endinterface
