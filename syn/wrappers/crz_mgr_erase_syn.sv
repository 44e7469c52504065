// Erasure pointer engine for block layout

module crz_mgr_erase_syn
  import crz_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           clear,
    input  logic                                           start,
    input  logic             [             1:0]            start_slot,
    input  logic                                           start_ap,
    input  logic             [             4:0]            start_count,
    input  crz_erase_range_t [ERASE_RANGES-1:0]            start_ranges,
    output logic                                           busy,
    output logic             [             1:0]            slot,
    output logic                                           ap,
    output logic                                           done,
    output logic                                           mem_en,
    output logic                                           mem_we,
    output logic             [   LLR_SLOTS-1:0]            llr_info_sel,
    output logic             [   LLR_SLOTS-1:0]            llr_parity_sel,
    output logic             [  LDPC_COL_W-1:0]            mem_col,
    output logic             [      LDPC_Z-1:0][LLR_W-1:0] mem_wdata,
    input  logic             [      LDPC_Z-1:0][LLR_W-1:0] mem_rdata
);

  crz_manager_erase u_erase (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .start         (start),
      .start_slot    (start_slot),
      .start_ap      (start_ap),
      .start_count   (start_count),
      .start_ranges  (start_ranges),
      .busy          (busy),
      .slot          (slot),
      .ap            (ap),
      .done          (done),
      .mem_en        (mem_en),
      .mem_we        (mem_we),
      .llr_info_sel  (llr_info_sel),
      .llr_parity_sel(llr_parity_sel),
      .mem_col       (mem_col),
      .mem_wdata     (mem_wdata),
      .mem_rdata     (mem_rdata)
  );

endmodule
