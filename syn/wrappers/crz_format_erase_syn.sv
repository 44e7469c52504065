// Format erasure range builder with flat ports for block layout

module crz_format_erase_syn
  import crz_pkg::*;
#(
    parameter  int unsigned LANES   = 8,
    localparam int unsigned ENTRY_W = $clog2(16)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                in_valid,
    input  logic                                in_first,
    input  logic                                in_last,
    input  logic             [       LANES-1:0] in_erase,
    input  logic             [       POS_W-1:0] in_fbase,
    input  logic                                in_full,
    input  logic             [     ENTRY_W-1:0] in_entry,
    output logic                                done,
    output logic                                done_full,
    output logic             [     ENTRY_W-1:0] done_entry,
    output logic             [            13:0] erased_bits,
    output logic             [             4:0] range_count,
    output crz_erase_range_t [ERASE_RANGES-1:0] ranges
);

  crz_format_erase #(
      .LANES  (LANES),
      .ENTRY_W(ENTRY_W)
  ) u_erase (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .in_valid   (in_valid),
      .in_first   (in_first),
      .in_last    (in_last),
      .in_erase   (in_erase),
      .in_fbase   (in_fbase),
      .in_full    (in_full),
      .in_entry   (in_entry),
      .done       (done),
      .done_full  (done_full),
      .done_entry (done_entry),
      .erased_bits(erased_bits),
      .range_count(range_count),
      .ranges     (ranges)
  );

endmodule
