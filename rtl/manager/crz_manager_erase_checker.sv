// Erase engine checker

module crz_manager_erase_checker
  import crz_pkg::*;
#(
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  reading,
    input logic                  writing,
    input logic                  ap,
    input logic [           1:0] slot,
    input logic                  mem_en,
    input logic                  mem_we,
    input logic [LDPC_COL_W-1:0] mem_col,
    input logic [     SLOTS-1:0] llr_info_sel,
    input logic [     SLOTS-1:0] llr_parity_sel
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // Strobes registered a clock ahead
  a_mem_en :
  assert property (mem_en == (reading || writing))
  else $error("erase strobe differs from the engine state");

  a_mem_we :
  assert property (mem_we == writing)
  else $error("erase write strobe differs from the engine state");

  for (genvar s = 0; s < int'(SLOTS); s++) begin : g_slot
    a_info_sel :
    assert property (llr_info_sel[s] ==
        (mem_en && !ap && slot == 2'(s) && mem_col < LDPC_COL_W'(LDPC_INFO_COLS)))
    else $error("erase select of the info macros of slot %0d is stale", s);

    a_parity_sel :
    assert property (llr_parity_sel[s] ==
        (mem_en && !ap && slot == 2'(s) && mem_col >= LDPC_COL_W'(LDPC_INFO_COLS)))
    else $error("erase select of the parity macros of slot %0d is stale", s);
  end

endmodule

`ifndef SYNTHESIS
bind crz_manager_erase crz_manager_erase_checker #(
    .SLOTS(SLOTS)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .reading       (state == ERASE_READ),
    .writing       (state == ERASE_WRITE),
    .ap            (ap),
    .slot          (slot),
    .mem_en        (mem_en),
    .mem_we        (mem_we),
    .mem_col       (mem_col),
    .llr_info_sel  (llr_info_sel),
    .llr_parity_sel(llr_parity_sel)
);
`endif
