// Channel LLR buffer with its writers for block layout

module crz_mgr_llr_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = LLR_SLOTS
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             live_valid,
    input  logic                             live_first,
    input  logic                             live_last,
    input  logic [     LANES-1:0][LLR_W-1:0] live_llr,
    input  logic [           1:0]            live_llr_slot,
    input  logic                             replay_valid,
    input  logic                             replay_first,
    input  logic                             replay_last,
    input  logic [     LANES-1:0][LLR_W-1:0] replay_llr,
    input  logic [           1:0]            replay_llr_slot,
    output logic [           1:0]            fill_done,
    output logic [           1:0][      1:0] fill_slot,
    input  logic                             rd_en,
    input  logic [           1:0]            rd_slot,
    input  logic [LDPC_COL_W-1:0]            rd_col,
    output logic [    LDPC_Z-1:0][LLR_W-1:0] rd_data,
    input  logic                             erase_en,
    input  logic [     SLOTS-1:0]            erase_info_sel,
    input  logic [     SLOTS-1:0]            erase_parity_sel,
    input  logic                             erase_we,
    input  logic [           1:0]            erase_slot,
    input  logic [LDPC_COL_W-1:0]            erase_col,
    input  logic [    LDPC_Z-1:0][LLR_W-1:0] erase_wdata,
    output logic [    LDPC_Z-1:0][LLR_W-1:0] erase_rdata,
    output logic                             collision
);

  crz_llr_if #(.LANES(LANES)) live (.clk(clk));
  crz_llr_if #(.LANES(LANES)) replay (.clk(clk));
  crz_llr_rd_if rd (.clk(clk));

  // Connect the writer streams
  assign live.valid      = live_valid;
  assign live.first      = live_first;
  assign live.last       = live_last;
  assign live.llr        = live_llr;
  assign live.llr_slot   = live_llr_slot;
  assign replay.valid    = replay_valid;
  assign replay.first    = replay_first;
  assign replay.last     = replay_last;
  assign replay.llr      = replay_llr;
  assign replay.llr_slot = replay_llr_slot;

  // Connect the decoder read port
  assign rd.en           = rd_en;
  assign rd.slot         = rd_slot;
  assign rd.col          = rd_col;
  assign rd_data         = rd.data;

  crz_manager_llr_store #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_llr_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .live_llr        (live),
      .replay_llr      (replay),
      .rd              (rd),
      .fill_done       (fill_done),
      .fill_slot       (fill_slot),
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
