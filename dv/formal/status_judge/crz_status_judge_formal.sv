// Good-status rule proof

module crz_status_judge_formal
  import crz_pkg::*;
(
    input logic        clk,
    input logic        has_data,
    input logic        aborted,
    input logic        syndrome_ok,
    input logic        crc_ok,
    input crz_result_e reported
);

  crz_result_e result;

  crz_status_judge u_judge (
      .has_data   (has_data),
      .aborted    (aborted),
      .syndrome_ok(syndrome_ok),
      .crc_ok     (crc_ok),
      .reported   (reported),
      .result     (result)
  );

  // Check the rule in every state
  always_ff @(posedge clk) begin
    assert (result != RESULT_GOOD || (has_data && syndrome_ok && crc_ok && !aborted));
    assert (!has_data || aborted || !(syndrome_ok && crc_ok) || result == RESULT_GOOD);
  end

endmodule
