// Channel LLR buffer with its live and replay writers

module crz_manager_llr_store #(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS,
    parameter int unsigned Z = crz_pkg::LDPC_Z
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
    input  logic             [              SLOTS-1:0]                     erase_info_sel,
    input  logic             [              SLOTS-1:0]                     erase_parity_sel,
    input  logic                                                           erase_we,
    input  logic             [                    1:0]                     erase_slot,
    input  logic             [crz_pkg::LDPC_COL_W-1:0]                     erase_col,
    input  logic             [                  Z-1:0][crz_pkg::LLR_W-1:0] erase_wdata,
    output logic             [                  Z-1:0][crz_pkg::LLR_W-1:0] erase_rdata,
    output logic                                                           collision
);
  import crz_pkg::*;

  logic [1:0]                   info_we;
  logic [1:0][  1:0]            info_slot;
  logic [1:0][  7:0]            info_col;
  logic [1:0][Z-1:0][LLR_W-1:0] info_data;
  logic [1:0]                   parity_we;
  logic [1:0][  1:0]            parity_slot;
  logic [1:0][  3:0]            parity_col;
  logic [1:0][Z-1:0][LLR_W-1:0] parity_data;

  // Write LLRs in codeword order
  crz_manager_llr_write #(
      .LANES(LANES),
      .Z    (Z)
  ) u_live_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .llr        (live_llr),
      .info_we    (info_we[0]),
      .info_slot  (info_slot[0]),
      .info_col   (info_col[0]),
      .info_data  (info_data[0]),
      .parity_we  (parity_we[0]),
      .parity_slot(parity_slot[0]),
      .parity_col (parity_col[0]),
      .parity_data(parity_data[0]),
      .done       (fill_done[0]),
      .done_slot  (fill_slot[0])
  );

  crz_manager_llr_write #(
      .LANES(LANES),
      .Z    (Z)
  ) u_replay_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .llr        (replay_llr),
      .info_we    (info_we[1]),
      .info_slot  (info_slot[1]),
      .info_col   (info_col[1]),
      .info_data  (info_data[1]),
      .parity_we  (parity_we[1]),
      .parity_slot(parity_slot[1]),
      .parity_col (parity_col[1]),
      .parity_data(parity_data[1]),
      .done       (fill_done[1]),
      .done_slot  (fill_slot[1])
  );

  crz_manager_llr_buffer #(
      .SLOTS(SLOTS),
      .Z    (Z)
  ) u_llr (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_info_we    (info_we),
      .write_info_slot  (info_slot),
      .write_info_col   (info_col),
      .write_info_data  (info_data),
      .write_parity_we  (parity_we),
      .write_parity_slot(parity_slot),
      .write_parity_col (parity_col),
      .write_parity_data(parity_data),
      .rd               (rd),
      .erase_en         (erase_en),
      .erase_info_sel   (erase_info_sel),
      .erase_parity_sel (erase_parity_sel),
      .erase_we         (erase_we),
      .erase_slot       (erase_slot),
      .erase_col        (erase_col),
      .erase_wdata      (erase_wdata),
      .erase_rdata      (erase_rdata),
      .collision        (collision)
  );

endmodule
