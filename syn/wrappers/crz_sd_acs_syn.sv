// Soft-detector ACS for block layout

module crz_sd_acs_syn
  import crz_pkg::*;
  import crz_sd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic                                in_start,
    input  logic [    PATHS-1:0][STEP_BM_W-1:0] in_bm,
    output logic [SD_STATES-1:0][     PM_W-1:0] pm,
    output logic [SD_STATES-1:0][          1:0] survivor,
    output logic [    PATHS-1:0][     PM_W-1:0] cand
);

  crz_sd_acs u_acs (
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
