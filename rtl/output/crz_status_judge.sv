// Sector verdict

module crz_status_judge
  import crz_pkg::*;
(
    input  logic        has_data,
    input  logic        aborted,
    input  logic        syndrome_ok,
    input  logic        crc_ok,
    input  crz_result_e reported,
    output crz_result_e result
);

  // Only a zero syndrome with a matching CRC makes a sector good
  always_comb begin
    if (!has_data) begin
      result = (reported == RESULT_GOOD) ? RESULT_UNCORRECTABLE : reported;
    end else if (aborted) begin
      result = RESULT_ABORTED;
    end else if (syndrome_ok && crc_ok) begin
      result = RESULT_GOOD;
    end else begin
      result = RESULT_UNCORRECTABLE;
    end
  end

endmodule
