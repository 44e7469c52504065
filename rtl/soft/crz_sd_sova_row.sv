// Register-exchange row of one state

module crz_sd_sova_row
  import crz_pkg::*;
  import crz_sd_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         update,
    input  logic [         2:0]                          in_shift,
    input  logic [         3:0][    PM_W-1:0]            in_cand,
    input  logic [         1:0]                          in_survivor,
    input  logic                                         odd,
    input  logic [         3:0][RE_DEPTH-1:0]            from_history,
    input  logic [         3:0][RE_DEPTH-1:0][REL_W-1:0] from_reliability,
    output logic [RE_DEPTH-1:0]                          history,
    output logic [RE_DEPTH-1:0][   REL_W-1:0]            reliability,
    output logic [         1:0]                          leave_bit,
    output logic [         1:0][   REL_W-1:0]            leave_rel
);

  // Competitor distances
  logic [3:0][REL_W-1:0] delta9;
  logic [1:0]            survivor9;

  always_ff @(posedge clk) begin
    survivor9 <= in_survivor;
    for (int q = 0; q < 4; q++) begin
      logic [PM_W-1:0] gap;
      logic [PM_W-1:0] scaled;
      gap    = in_cand[q] - in_cand[in_survivor];
      scaled = gap >> in_shift;
      delta9[q] <= (scaled > PM_W'(REL_MAX)) ? REL_W'(REL_MAX) : REL_W'(scaled);
    end
  end

  // Extend the survivor and lower the reliabilities where a competitor disagrees
  logic [RE_DEPTH-1:0]            next_history;
  logic [RE_DEPTH-1:0][REL_W-1:0] next_reliability;

  always_comb begin
    logic [3:0][RE_DEPTH-1:0] proposal;
    for (int q = 0; q < 4; q++) begin
      proposal[q][0] = odd ^ q[1];
      proposal[q][1] = q[1] ^ q[0];
      for (int i = 2; i < RE_DEPTH; i++) begin
        proposal[q][i] = from_history[q][i-2];
      end
    end
    for (int i = 0; i < RE_DEPTH; i++) begin
      logic [REL_W-1:0] rel;
      rel = (i < 2) ? REL_W'(REL_MAX) : from_reliability[survivor9][i-2];
      for (int q = 0; q < 4; q++) begin
        if (q != int'(survivor9) && proposal[q][i] != proposal[survivor9][i] && delta9[q] < rel)
        begin
          rel = delta9[q];
        end
      end
      next_history[i]     = proposal[survivor9][i];
      next_reliability[i] = rel;
    end
  end

  // Update the row and take the pair that leaves it
  always_ff @(posedge clk) begin
    if (update) begin
      history     <= next_history;
      reliability <= next_reliability;
    end
    leave_bit[0] <= from_history[survivor9][RE_DEPTH-1];
    leave_rel[0] <= from_reliability[survivor9][RE_DEPTH-1];
    leave_bit[1] <= from_history[survivor9][RE_DEPTH-2];
    leave_rel[1] <= from_reliability[survivor9][RE_DEPTH-2];
  end

endmodule
