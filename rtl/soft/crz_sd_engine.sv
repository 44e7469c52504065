// NP-SOVA window engine

module crz_sd_engine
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
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic          [1:0]                            alloc,
    input  crz_sd_win_t   [1:0]                            alloc_win,
    input  logic          [1:0]                            complete,
    input  logic          [1:0]                            complete_cut,
    input  logic          [1:0]                            complete_end,
    input  logic          [1:0][  ROW_W-1:0]               complete_row,
    input  logic          [1:0]                            wr_en,
    input  logic          [1:0][  ROW_W-1:0]               wr_row,
    input  logic          [1:0][  LANES-1:0][SAMPLE_W-1:0] wr_data,
    output crz_sd_store_e [1:0]                            store_state,
    output crz_sd_half_e  [1:0]                            half_state,
    output logic          [1:0]                            half_first,
    output logic          [1:0]                            half_last,
    output logic          [1:0]                            half_end,
    output logic          [1:0][        1:0]               half_slot,
    input  logic          [1:0]                            rd_free,
    input  logic          [1:0][OUT_ROW_W:0]               rd_row,
    output logic          [1:0][  LANES-1:0][   LLR_W-1:0] rd_llr
);

  // Window stores, read-out and LLR halves
  crz_sd_tag_t                                read_tag;
  logic          [            1:0][ EQ_W-1:0] pair_y;
  logic          [            1:0]            pair_erase;
  logic          [            1:0][LLR_W-1:0] pair_apriori;
  crz_target_t                                win_target;
  crz_np_entry_t [NP_PATTERNS-1:0]            win_np;
  crz_sd_tag_t                                bm_tag;
  crz_sd_tag_t                                acs_tag;
  crz_sd_tag_t                                sova_tag;
  logic          [            1:0]            sova_bit;
  logic          [            1:0][REL_W-1:0] sova_rel;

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

  // Branch metrics
  logic [PATHS-1:0][STEP_BM_W-1:0] bm;

  crz_sd_bmu u_bmu (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_tag    (read_tag),
      .in_y      (pair_y),
      .in_erase  (pair_erase),
      .in_apriori(pair_apriori),
      .in_target (win_target),
      .in_np     (win_np),
      .out_tag   (bm_tag),
      .out_bm    (bm)
  );

  // Add-compare-select
  logic [SD_STATES-1:0][PM_W-1:0] pm;
  logic [SD_STATES-1:0][     1:0] survivor;
  logic [    PATHS-1:0][PM_W-1:0] cand;

  crz_sd_acs u_acs (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(bm_tag.valid),
      .in_start(bm_tag.start),
      .in_bm   (bm),
      .pm      (pm),
      .survivor(survivor),
      .cand    (cand)
  );

  // Reliability update
  crz_sd_sova u_sova (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_tag     (acs_tag),
      .in_pm      (pm),
      .in_survivor(survivor),
      .in_cand    (cand),
      .out_tag    (sova_tag),
      .out_bit    (sova_bit),
      .out_rel    (sova_rel)
  );

endmodule
