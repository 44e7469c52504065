// Soft-output reliability update

module crz_sd_sova
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned ROWS = SD_STATES
) (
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

  // Best state of each group
  crz_sd_tag_t                   tag9;
  logic        [GROUPS-1:0][1:0] group_best9;
  logic signed [  PM_W-1:0]      group_rel9  [GROUPS];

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

  // Register exchange, one row per state
  logic [SD_STATES-1:0][RE_DEPTH-1:0]            history;
  logic [SD_STATES-1:0][RE_DEPTH-1:0][REL_W-1:0] reliability;
  logic [SD_STATES-1:0][         1:0]            leave_bit10;
  logic [SD_STATES-1:0][         1:0][REL_W-1:0] leave_rel10;

  for (genvar s = 0; s < SD_STATES; s++) begin : g_row
    if (s < ROWS) begin : g_on
      localparam int unsigned FIRST = 4 * (s % 4);
      localparam logic [STATE_W-1:0] STATE = STATE_W'(s);

      crz_sd_sova_row u_row (
          .clk             (clk),
          .update          (tag9.valid),
          .in_shift        (in_tag.shift),
          .in_cand         (in_cand[4*s+:4]),
          .in_survivor     (in_survivor[s]),
          .odd             (STATE[0]),
          .from_history    (history[FIRST+:4]),
          .from_reliability(reliability[FIRST+:4]),
          .history         (history[s]),
          .reliability     (reliability[s]),
          .leave_bit       (leave_bit10[s]),
          .leave_rel       (leave_rel10[s])
      );
    end else begin : g_off
      assign history[s]     = '0;
      assign reliability[s] = '0;
      assign leave_bit10[s] = '0;
      assign leave_rel10[s] = '0;
    end
  end

  // Pick the best state
  crz_sd_tag_t               tag10;
  logic        [STATE_W-1:0] best10;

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
