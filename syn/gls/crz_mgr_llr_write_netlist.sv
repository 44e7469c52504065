// Channel LLR writer netlist behind the sub-unit's own ports

module crz_manager_llr_write #(
    parameter int unsigned LANES = 8
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    clear,
           crz_llr_if.dst                                           llr,
    output logic                                                    info_we,
    output logic          [                1:0]                     info_slot,
    output logic          [                7:0]                     info_col,
    output logic          [crz_pkg::LDPC_Z-1:0][crz_pkg::LLR_W-1:0] info_data,
    output logic                                                    parity_we,
    output logic          [                1:0]                     parity_slot,
    output logic          [                3:0]                     parity_col,
    output logic          [crz_pkg::LDPC_Z-1:0][crz_pkg::LLR_W-1:0] parity_data,
    output logic                                                    done,
    output logic          [                1:0]                     done_slot
);

  // The netlist is synthesized for 8 lanes, and its stream port fits no other lane count
  crz_mgr_llr_write_syn u_netlist (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .llr_valid   (llr.valid),
      .llr_first   (llr.first),
      .llr_last    (llr.last),
      .llr_llr     (llr.llr),
      .llr_llr_slot(llr.llr_slot),
      .info_we     (info_we),
      .info_slot   (info_slot),
      .info_col    (info_col),
      .info_data   (info_data),
      .parity_we   (parity_we),
      .parity_slot (parity_slot),
      .parity_col  (parity_col),
      .parity_data (parity_data),
      .done        (done),
      .done_slot   (done_slot)
  );

endmodule
