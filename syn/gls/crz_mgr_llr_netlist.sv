// Channel LLR buffer netlist behind the sub-unit's own ports

module crz_manager_llr_store #(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           clear,
           crz_llr_if.dst                                                  live_llr,
           crz_llr_if.dst                                                  replay_llr,
           crz_llr_rd_if.rsp                                               rd,
    output logic             [                    1:0]                     fill_done,
    output logic             [                    1:0][               1:0] fill_slot,
    input  logic                                                           erase_en,
    input  logic             [ crz_pkg::LLR_SLOTS-1:0]                     erase_info_sel,
    input  logic             [ crz_pkg::LLR_SLOTS-1:0]                     erase_parity_sel,
    input  logic                                                           erase_we,
    input  logic             [                    1:0]                     erase_slot,
    input  logic             [crz_pkg::LDPC_COL_W-1:0]                     erase_col,
    input  logic             [    crz_pkg::LDPC_Z-1:0][crz_pkg::LLR_W-1:0] erase_wdata,
    output logic             [    crz_pkg::LDPC_Z-1:0][crz_pkg::LLR_W-1:0] erase_rdata,
    output logic                                                           collision
);

  // The netlist is synthesized for 8 lanes and three slots, and its ports fit no other form
  crz_mgr_llr_syn u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .live_valid      (live_llr.valid),
      .live_first      (live_llr.first),
      .live_last       (live_llr.last),
      .live_llr        (live_llr.llr),
      .live_llr_slot   (live_llr.llr_slot),
      .replay_valid    (replay_llr.valid),
      .replay_first    (replay_llr.first),
      .replay_last     (replay_llr.last),
      .replay_llr      (replay_llr.llr),
      .replay_llr_slot (replay_llr.llr_slot),
      .fill_done       (fill_done),
      .fill_slot       (fill_slot),
      .rd_en           (rd.en),
      .rd_slot         (rd.slot),
      .rd_col          (rd.col),
      .rd_data         (rd.data),
      .erase_en        (erase_en),
      .erase_info_sel  (erase_info_sel),
      .erase_parity_sel(erase_parity_sel),
      .erase_we        (erase_we),
      .erase_slot      (erase_slot),
      .erase_col       (erase_col),
      .erase_wdata     (erase_wdata),
      .erase_rdata     (erase_rdata),
      .collision       (collision)
  );

endmodule
