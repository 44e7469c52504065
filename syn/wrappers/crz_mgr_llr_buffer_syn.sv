// Channel LLR buffer with flat ports for block layout

module crz_mgr_llr_buffer_syn
  import crz_pkg::*;
#(
    parameter int unsigned SLOTS = LLR_SLOTS
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [           1:0]                        write_info_we,
    input  logic [           1:0][       1:0]            write_info_slot,
    input  logic [           1:0][       7:0]            write_info_col,
    input  logic [           1:0][LDPC_Z-1:0][LLR_W-1:0] write_info_data,
    input  logic [           1:0]                        write_parity_we,
    input  logic [           1:0][       1:0]            write_parity_slot,
    input  logic [           1:0][       3:0]            write_parity_col,
    input  logic [           1:0][LDPC_Z-1:0][LLR_W-1:0] write_parity_data,
    input  logic                                         rd_en,
    input  logic [           1:0]                        rd_slot,
    input  logic [LDPC_COL_W-1:0]                        rd_col,
    output logic [    LDPC_Z-1:0][ LLR_W-1:0]            rd_data,
    input  logic                                         erase_en,
    input  logic [     SLOTS-1:0]                        erase_info_sel,
    input  logic [     SLOTS-1:0]                        erase_parity_sel,
    input  logic                                         erase_we,
    input  logic [           1:0]                        erase_slot,
    input  logic [LDPC_COL_W-1:0]                        erase_col,
    input  logic [    LDPC_Z-1:0][ LLR_W-1:0]            erase_wdata,
    output logic [    LDPC_Z-1:0][ LLR_W-1:0]            erase_rdata,
    output logic                                         collision
);

  crz_llr_rd_if rd (.clk(clk));

  assign rd.en   = rd_en;
  assign rd.slot = rd_slot;
  assign rd.col  = rd_col;
  assign rd_data = rd.data;

  crz_manager_llr_buffer #(
      .SLOTS(SLOTS)
  ) u_llr (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_info_we    (write_info_we),
      .write_info_slot  (write_info_slot),
      .write_info_col   (write_info_col),
      .write_info_data  (write_info_data),
      .write_parity_we  (write_parity_we),
      .write_parity_slot(write_parity_slot),
      .write_parity_col (write_parity_col),
      .write_parity_data(write_parity_data),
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
