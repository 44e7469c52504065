// FDTS OR of ANDs over the planes

module crz_fdts_vote (
    input  logic [3:0][15:0] wins,
    output logic [3:0]       hypothesis
);

  // A path with root one that beats every path with root zero decides one
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      hypothesis[h] = 1'b0;
      for (int upper = 0; upper < 4; upper++) begin
        logic all_lower;
        all_lower = 1'b1;
        for (int lower = 0; lower < 4; lower++) begin
          all_lower &= wins[h][upper*4+lower];
        end
        hypothesis[h] |= all_lower;
      end
    end
  end

endmodule
