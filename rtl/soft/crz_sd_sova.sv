// Soft-output reliability update

module crz_sd_sova
  import crz_pkg::*;
  import crz_sd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  crz_sd_tag_t                            in_tag,
    input  logic        [SD_STATES-1:0][ PM_W-1:0] in_pm,
    input  logic        [SD_STATES-1:0][      1:0] in_survivor,
    input  logic        [    PATHS-1:0][ PM_W-1:0] in_cand,
    output crz_sd_tag_t                            out_tag,
    output logic        [          1:0]            out_bit,
    output logic        [          1:0][REL_W-1:0] out_rel
);

  localparam int unsigned GROUPS = SD_STATES / 4;

  // Competitor distances
  crz_sd_tag_t                                 tag9;
  logic        [SD_STATES-1:0][3:0][REL_W-1:0] delta9;
  logic        [SD_STATES-1:0][1:0]            survivor9;
  logic        [   GROUPS-1:0][1:0]            group_best9;
  logic signed [     PM_W-1:0]                 group_rel9  [GROUPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag9.valid <= 1'b0;
    end else begin
      tag9.valid <= in_tag.valid;
    end
    tag9.start       <= in_tag.start;
    tag9.finish      <= in_tag.finish;
    tag9.first_win   <= in_tag.first_win;
    tag9.last_win    <= in_tag.last_win;
    tag9.half        <= in_tag.half;
    tag9.step        <= in_tag.step;
    tag9.shift       <= in_tag.shift;
    tag9.out_erase   <= in_tag.out_erase;
    tag9.out_apriori <= in_tag.out_apriori;
    survivor9        <= in_survivor;
    for (int s = 0; s < SD_STATES; s++) begin
      for (int q = 0; q < 4; q++) begin
        logic [PM_W-1:0] gap;
        logic [PM_W-1:0] scaled;
        gap    = in_cand[4*s+q] - in_cand[4*s+int'(in_survivor[s])];
        scaled = gap >> in_tag.shift;
        delta9[s][q] <= (scaled > PM_W'(REL_MAX)) ? REL_W'(REL_MAX) : REL_W'(scaled);
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      logic        [     1:0] best;
      logic signed [PM_W-1:0] best_rel;
      best     = 2'd0;
      best_rel = PM_W'(in_pm[4*g] - in_pm[0]);
      for (int i = 1; i < 4; i++) begin
        logic signed [PM_W-1:0] rel;
        rel = PM_W'(in_pm[4*g+i] - in_pm[0]);
        if (rel < best_rel) begin
          best     = 2'(i);
          best_rel = rel;
        end
      end
      group_best9[g] <= best;
      group_rel9[g]  <= best_rel;
    end
  end

  // Register exchange of decisions and reliabilities
  logic [SD_STATES-1:0][RE_DEPTH-1:0]            history;
  logic [SD_STATES-1:0][RE_DEPTH-1:0][REL_W-1:0] reliability;
  logic [SD_STATES-1:0][RE_DEPTH-1:0]            next_history;
  logic [SD_STATES-1:0][RE_DEPTH-1:0][REL_W-1:0] next_reliability;
  logic [SD_STATES-1:0][         1:0]            leave_bit;
  logic [SD_STATES-1:0][         1:0][REL_W-1:0] leave_rel;

  always_comb begin
    for (int s = 0; s < SD_STATES; s++) begin
      logic [        3:0][RE_DEPTH-1:0] proposal;
      logic [        1:0]               win;
      logic [STATE_W-1:0]               origin;
      win    = survivor9[s];
      origin = STATE_W'(4 * (s % 4) + win);
      for (int q = 0; q < 4; q++) begin
        logic [STATE_W-1:0] from;
        from = STATE_W'(4 * (s % 4) + q);
        proposal[q][0] = s[0] ^ q[1];
        proposal[q][1] = q[1] ^ q[0];
        for (int i = 2; i < RE_DEPTH; i++) begin
          proposal[q][i] = history[from][i-2];
        end
      end
      for (int i = 0; i < RE_DEPTH; i++) begin
        logic [REL_W-1:0] rel;
        rel = (i < 2) ? REL_W'(REL_MAX) : reliability[origin][i-2];
        for (int q = 0; q < 4; q++) begin
          if (q != int'(win) && proposal[q][i] != proposal[win][i] && delta9[s][q] < rel) begin
            rel = delta9[s][q];
          end
        end
        next_history[s][i]     = proposal[win][i];
        next_reliability[s][i] = rel;
      end
      leave_bit[s][0] = history[origin][RE_DEPTH-1];
      leave_rel[s][0] = reliability[origin][RE_DEPTH-1];
      leave_bit[s][1] = history[origin][RE_DEPTH-2];
      leave_rel[s][1] = reliability[origin][RE_DEPTH-2];
    end
  end

  // Update the registers and pick the best state
  crz_sd_tag_t                                 tag10;
  logic        [SD_STATES-1:0][1:0]            leave_bit10;
  logic        [SD_STATES-1:0][1:0][REL_W-1:0] leave_rel10;
  logic        [  STATE_W-1:0]                 best10;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag10.valid <= 1'b0;
    end else begin
      tag10.valid <= tag9.valid;
    end
    tag10.start       <= tag9.start;
    tag10.finish      <= tag9.finish;
    tag10.first_win   <= tag9.first_win;
    tag10.last_win    <= tag9.last_win;
    tag10.half        <= tag9.half;
    tag10.step        <= tag9.step;
    tag10.shift       <= tag9.shift;
    tag10.out_erase   <= tag9.out_erase;
    tag10.out_apriori <= tag9.out_apriori;
    if (tag9.valid) begin
      history     <= next_history;
      reliability <= next_reliability;
    end
    leave_bit10 <= leave_bit;
    leave_rel10 <= leave_rel;
    begin
      logic        [     1:0] group;
      logic signed [PM_W-1:0] best_rel;
      group    = 2'd0;
      best_rel = group_rel9[0];
      for (int g = 1; g < GROUPS; g++) begin
        if (group_rel9[g] < best_rel) begin
          group    = 2'(g);
          best_rel = group_rel9[g];
        end
      end
      best10 <= {group, group_best9[group]};
    end
  end

  // Take the leaving pair of the best state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_tag.valid <= 1'b0;
    end else begin
      out_tag.valid <= tag10.valid;
    end
    out_tag.start       <= tag10.start;
    out_tag.finish      <= tag10.finish;
    out_tag.first_win   <= tag10.first_win;
    out_tag.last_win    <= tag10.last_win;
    out_tag.half        <= tag10.half;
    out_tag.step        <= tag10.step;
    out_tag.shift       <= tag10.shift;
    out_tag.out_erase   <= tag10.out_erase;
    out_tag.out_apriori <= tag10.out_apriori;
    out_bit             <= leave_bit10[best10];
    out_rel             <= leave_rel10[best10];
  end

endmodule
