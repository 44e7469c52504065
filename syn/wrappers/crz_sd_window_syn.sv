// Soft-detector engine without its datapath for block layout

module crz_sd_window_syn
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter  int unsigned LANES     = 8,
    parameter  bit          SHARED    = 0,
    localparam int unsigned ROWS      = WIN_SPAN / LANES,
    localparam int unsigned ROW_W     = $clog2(ROWS),
    localparam int unsigned OUT_ROWS  = WIN_PAYLOAD / LANES,
    localparam int unsigned OUT_ROW_W = $clog2(OUT_ROWS),
    localparam int unsigned SAMPLE_W  = EQ_W + 1 + LLR_W
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic          [            1:0]                            alloc,
    input  crz_sd_win_t   [            1:0]                            alloc_win,
    input  logic          [            1:0]                            complete,
    input  logic          [            1:0]                            complete_cut,
    input  logic          [            1:0]                            complete_end,
    input  logic          [            1:0][  ROW_W-1:0]               complete_row,
    input  logic          [            1:0]                            wr_en,
    input  logic          [            1:0][  ROW_W-1:0]               wr_row,
    input  logic          [            1:0][  LANES-1:0][SAMPLE_W-1:0] wr_data,
    output crz_sd_store_e [            1:0]                            store_state,
    output crz_sd_half_e  [            1:0]                            half_state,
    output logic          [            1:0]                            half_first,
    output logic          [            1:0]                            half_last,
    output logic          [            1:0]                            half_end,
    output logic          [            1:0][        1:0]               half_slot,
    input  logic          [            1:0]                            rd_free,
    input  logic          [            1:0][OUT_ROW_W:0]               rd_row,
    output logic          [            1:0][  LANES-1:0][   LLR_W-1:0] rd_llr,
    output crz_sd_tag_t                                                read_tag,
    output logic          [            1:0][   EQ_W-1:0]               pair_y,
    output logic          [            1:0]                            pair_erase,
    output logic          [            1:0][  LLR_W-1:0]               pair_apriori,
    output crz_target_t                                                win_target,
    output crz_np_entry_t [NP_PATTERNS-1:0]                            win_np,
    input  crz_sd_tag_t                                                bm_tag,
    output crz_sd_tag_t                                                acs_tag,
    // The tag carries every field to the end of the pipeline, where only a few are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  crz_sd_tag_t                                                sova_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [            1:0]                            sova_bit,
    input  logic          [            1:0][  REL_W-1:0]               sova_rel
);

  crz_sd_window #(
      .LANES (LANES),
      .SHARED(SHARED)
  ) u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc),
      .alloc_win   (alloc_win),
      .complete    (complete),
      .complete_cut(complete_cut),
      .complete_end(complete_end),
      .complete_row(complete_row),
      .wr_en       (wr_en),
      .wr_row      (wr_row),
      .wr_data     (wr_data),
      .store_state (store_state),
      .half_state  (half_state),
      .half_first  (half_first),
      .half_last   (half_last),
      .half_end    (half_end),
      .half_slot   (half_slot),
      .rd_free     (rd_free),
      .rd_row      (rd_row),
      .rd_llr      (rd_llr),
      .read_tag    (read_tag),
      .pair_y      (pair_y),
      .pair_erase  (pair_erase),
      .pair_apriori(pair_apriori),
      .win_target  (win_target),
      .win_np      (win_np),
      .bm_tag      (bm_tag),
      .acs_tag     (acs_tag),
      .sova_tag    (sova_tag),
      .sova_bit    (sova_bit),
      .sova_rel    (sova_rel)
  );

endmodule
