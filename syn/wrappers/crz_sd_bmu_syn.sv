// Soft-detector branch metrics for block layout

module crz_sd_bmu_syn
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned SLICES = NP_PATTERNS
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  crz_sd_tag_t                                    in_tag,
    input  logic          [            1:0][     EQ_W-1:0] in_y,
    input  logic          [            1:0]                in_erase,
    input  logic          [            1:0][    LLR_W-1:0] in_apriori,
    input  crz_target_t                                    in_target,
    input  crz_np_entry_t [NP_PATTERNS-1:0]                in_np,
    output crz_sd_tag_t                                    out_tag,
    output logic          [      PATHS-1:0][STEP_BM_W-1:0] out_bm
);

  crz_sd_bmu #(
      .SLICES(SLICES)
  ) u_bmu (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_tag    (in_tag),
      .in_y      (in_y),
      .in_erase  (in_erase),
      .in_apriori(in_apriori),
      .in_target (in_target),
      .in_np     (in_np),
      .out_tag   (out_tag),
      .out_bm    (out_bm)
  );

endmodule
