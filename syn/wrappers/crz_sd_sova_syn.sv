// Soft-detector SOVA for block layout

module crz_sd_sova_syn
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned ROWS = SD_STATES
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  crz_sd_tag_t                            in_tag,
    input  logic        [SD_STATES-1:0][ PM_W-1:0] in_pm,
    input  logic        [SD_STATES-1:0][      1:0] in_survivor,
    input  logic        [    PATHS-1:0][ PM_W-1:0] in_cand,
    output crz_sd_tag_t                            out_tag,
    output logic        [          1:0]            out_bit,
    output logic        [          1:0][REL_W-1:0] out_rel
);

  crz_sd_sova #(
      .ROWS(ROWS)
  ) u_sova (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_tag     (in_tag),
      .in_pm      (in_pm),
      .in_survivor(in_survivor),
      .in_cand    (in_cand),
      .out_tag    (out_tag),
      .out_bit    (out_bit),
      .out_rel    (out_rel)
  );

endmodule
