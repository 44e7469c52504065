// Preamble run detector

module crz_format_preamble #(
    parameter int unsigned LANES = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    input  logic                      in_start,
    input  logic [crz_pkg::POS_W-1:0] in_base,
    input  logic [         LANES-1:0] in_code,
    input  logic [         LANES-1:0] in_erase,
    input  logic [               7:0] threshold,
    output logic                      found,
    output logic [crz_pkg::POS_W-1:0] found_pos,
    output logic                      found_flagged,
    output logic                      found_anchor_code,
    output logic                      expired
);
  import crz_pkg::*;

  localparam int unsigned RUN_W = 9;
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  // Detection may come from the gap field when the preamble decisions are still wrong
  localparam int unsigned DETECT_LIMIT = SYNC_B_OFFSET;

  logic                          prev_code;
  logic                          prev_erase;
  logic [LANES-1:0]              good;
  logic [LANES-1:0][COUNT_W-1:0] trail;
  logic [LANES-1:0]              all_good;
  logic [LANES-1:0]              erased_up_to;

  logic                          stage_valid;
  logic                          stage_start;
  logic [POS_W-1:0]              stage_base;
  logic [LANES-1:0]              stage_code;
  logic [LANES-1:0][COUNT_W-1:0] stage_trail;
  logic [LANES-1:0]              stage_all;
  logic [LANES-1:0]              stage_erased;

  logic [RUN_W-1:0]              run;
  logic [RUN_W-1:0]              run_in;
  logic                          armed;
  logic                          armed_in;
  logic                          erased_seen;
  logic                          erased_in;
  logic [RUN_W-1:0]              need;
  logic [LANES-1:0][  RUN_W-1:0] lane_run;
  logic [LANES-1:0]              lane_hit;
  logic                          any_hit;
  logic [POS_W-1:0]              hit_pos;
  logic                          hit_flagged;
  logic                          hit_anchor_code;
  logic [POS_W-1:0]              last_pos;

  // Mark bits that continue the alternation
  // Code bit 0 takes in the NRZ level before the gate, so bit 1 never continues a run and the
  // run cannot move with the read polarity.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (i == 0) begin
        good[i] = !in_start && (in_code[0] != prev_code) && !in_erase[0] && !prev_erase;
      end else begin
        good[i] = !(in_start && i == 1) && (in_code[i] != in_code[i-1]) && !in_erase[i] &&
            !in_erase[i-1];
      end
    end
  end

  // Count trailing good bits per lane
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (i == 0) begin
        trail[i] = COUNT_W'(good[0]);
        all_good[i] = good[0];
      end else begin
        trail[i] = good[i] ? trail[i-1] + COUNT_W'(1) : '0;
        all_good[i] = all_good[i-1] && good[i];
      end
    end
  end

  // Mark lanes with an erased bit at or before them
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (i == 0) erased_up_to[i] = in_erase[0];
      else erased_up_to[i] = erased_up_to[i-1] || in_erase[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prev_code <= 1'b0;
      prev_erase <= 1'b1;
      stage_valid <= 1'b0;
      stage_start <= 1'b0;
      stage_base <= '0;
      stage_code <= '0;
      stage_trail <= '0;
      stage_all <= '0;
      stage_erased <= '0;
    end else begin
      stage_valid <= in_valid;
      stage_start <= in_start && in_valid;
      if (in_valid) begin
        prev_code <= in_code[LANES-1];
        prev_erase <= in_erase[LANES-1];
        stage_base <= in_base;
        stage_code <= in_code;
        stage_trail <= trail;
        stage_all <= all_good;
        stage_erased <= erased_up_to;
      end
    end
  end

  // Extend the run across clocks
  assign run_in = stage_start ? '0 : run;
  assign armed_in = stage_start ? 1'b1 : armed;
  assign erased_in = stage_start ? 1'b0 : erased_seen;
  assign need = (threshold == 8'd0) ? RUN_W'(1) : RUN_W'(threshold);
  assign last_pos = stage_base + POS_W'(LANES - 1);

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (stage_all[i]) begin
        lane_run[i] = (run_in > RUN_MAX - RUN_W'(i + 1)) ? RUN_MAX : run_in + RUN_W'(i + 1);
      end else begin
        lane_run[i] = RUN_W'(stage_trail[i]);
      end
      lane_hit[i] = stage_valid && armed_in && (lane_run[i] >= need) &&
          (stage_base + POS_W'(i) < POS_W'(DETECT_LIMIT));
    end
  end

  // Pick the first lane over the threshold
  // The run alternates from its anchor bit P - T to P, so the anchor's code bit is c(P) xor T[0].
  always_comb begin
    any_hit = 1'b0;
    hit_pos = '0;
    hit_flagged = 1'b0;
    hit_anchor_code = 1'b0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (lane_hit[i]) begin
        any_hit = 1'b1;
        hit_pos = stage_base + POS_W'(i);
        hit_flagged = erased_in || stage_erased[i];
        hit_anchor_code = stage_code[i] ^ need[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      run <= '0;
      armed <= 1'b0;
      found <= 1'b0;
      found_pos <= '0;
      found_flagged <= 1'b0;
      found_anchor_code <= 1'b0;
      expired <= 1'b0;
      erased_seen <= 1'b0;
    end else begin
      found   <= any_hit;
      expired <= stage_valid && armed_in && !any_hit && (last_pos >= POS_W'(DETECT_LIMIT - 1));
      if (any_hit) begin
        found_pos <= hit_pos;
        found_flagged <= hit_flagged;
        found_anchor_code <= hit_anchor_code;
      end
      if (stage_valid) begin
        erased_seen <= erased_in || stage_erased[LANES-1];
        run <= lane_run[LANES-1];
        armed <= armed_in && !any_hit && (last_pos < POS_W'(DETECT_LIMIT - 1));
      end
    end
  end

endmodule
