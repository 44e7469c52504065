// ACS netlist behind the unit's own ports

module crz_sd_acs
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned BRANCH_W = STEP_BM_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic                               in_start,
    input  logic [    PATHS-1:0][BRANCH_W-1:0] in_bm,
    output logic [SD_STATES-1:0][METRIC_W-1:0] pm,
    output logic [SD_STATES-1:0][         1:0] survivor,
    output logic [    PATHS-1:0][METRIC_W-1:0] cand
);

  // The netlist is synthesized with the default widths, and the ports fit no other
  crz_sd_acs_syn u_netlist (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_bm   (in_bm),
      .pm      (pm),
      .survivor(survivor),
      .cand    (cand)
  );

endmodule
