// Channel LLR writer with flat ports for block layout

module crz_mgr_llr_write_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         llr_valid,
    input  logic                         llr_first,
    input  logic                         llr_last,
    input  logic [ LANES-1:0][LLR_W-1:0] llr_llr,
    input  logic [       1:0]            llr_llr_slot,
    output logic                         info_we,
    output logic [       1:0]            info_slot,
    output logic [       7:0]            info_col,
    output logic [LDPC_Z-1:0][LLR_W-1:0] info_data,
    output logic                         parity_we,
    output logic [       1:0]            parity_slot,
    output logic [       3:0]            parity_col,
    output logic [LDPC_Z-1:0][LLR_W-1:0] parity_data,
    output logic                         done,
    output logic [       1:0]            done_slot
);

  crz_llr_if #(.LANES(LANES)) llr (.clk(clk));

  assign llr.valid    = llr_valid;
  assign llr.first    = llr_first;
  assign llr.last     = llr_last;
  assign llr.llr      = llr_llr;
  assign llr.llr_slot = llr_llr_slot;

  crz_manager_llr_write #(
      .LANES(LANES)
  ) u_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .llr        (llr),
      .info_we    (info_we),
      .info_slot  (info_slot),
      .info_col   (info_col),
      .info_data  (info_data),
      .parity_we  (parity_we),
      .parity_slot(parity_slot),
      .parity_col (parity_col),
      .parity_data(parity_data),
      .done       (done),
      .done_slot  (done_slot)
  );

endmodule
