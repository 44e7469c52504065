// Erase engine netlist behind the sub-unit's own ports

module crz_manager_erase (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic [1:0] start_slot,
    input logic start_ap,
    input logic [4:0] start_count,
    input crz_pkg::crz_erase_range_t [crz_pkg::ERASE_RANGES-1:0] start_ranges,
    output logic busy,
    output logic [1:0] slot,
    output logic ap,
    output logic done,
    output logic mem_en,
    output logic mem_we,
    output logic [crz_pkg::LLR_SLOTS-1:0] llr_info_sel,
    output logic [crz_pkg::LLR_SLOTS-1:0] llr_parity_sel,
    output logic [crz_pkg::LDPC_COL_W-1:0] mem_col,
    output logic [crz_pkg::LDPC_Z-1:0][crz_pkg::LLR_W-1:0] mem_wdata,
    input logic [crz_pkg::LDPC_Z-1:0][crz_pkg::LLR_W-1:0] mem_rdata
);

  crz_mgr_erase_syn u_netlist (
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
