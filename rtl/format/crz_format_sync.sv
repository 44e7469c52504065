// Sync mark correlators

module crz_format_sync #(
    parameter int unsigned LANES = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             in_valid,
    input  logic             in_start,
    input  logic [LANES-1:0] in_code,
    input  logic [LANES-1:0] in_erase,
    input  logic [      5:0] max_distance,
    input  logic [      5:0] min_bits,
    output logic [LANES-1:0] hit_a,
    output logic [LANES-1:0] hit_b
);
  import crz_pkg::*;

  // Keep one bit more than a mark, because its first transition reaches into the field ahead
  localparam int unsigned HIST = SYNC_BITS;
  localparam int unsigned SPAN = HIST + LANES;
  localparam int unsigned GROUPS = SYNC_BITS / 8;

  // The preamble and the gap field both end on a code bit of 1
  localparam logic FIELD_LAST = 1'b1;
  localparam logic [SYNC_BITS-1:0] SYNC_DIFF_A =
      SYNC_MARK_A ^ {FIELD_LAST, SYNC_MARK_A[SYNC_BITS-1:1]};
  localparam logic [SYNC_BITS-1:0] SYNC_DIFF_B =
      SYNC_MARK_B ^ {FIELD_LAST, SYNC_MARK_B[SYNC_BITS-1:1]};

  logic [HIST-1:0] hist_code;
  logic [HIST-1:0] hist_erase;
  logic [SPAN-1:0] span_code;
  logic [SPAN-1:0] span_erase;
  logic [SPAN-2:0] span_trans;
  logic [SPAN-2:0] span_trans_erase;

  logic [LANES-1:0][GROUPS-1:0][3:0] part_a;
  logic [LANES-1:0][GROUPS-1:0][3:0] part_b;
  logic [LANES-1:0][GROUPS-1:0][3:0] part_n;
  logic [LANES-1:0][GROUPS-1:0][3:0] sum_part_a;
  logic [LANES-1:0][GROUPS-1:0][3:0] sum_part_b;
  logic [LANES-1:0][GROUPS-1:0][3:0] sum_part_n;
  logic [LANES-1:0][5:0] dist_a;
  logic [LANES-1:0][5:0] dist_b;
  logic [LANES-1:0][5:0] known;
  logic [LANES-1:0][5:0] total_a;
  logic [LANES-1:0][5:0] total_b;
  logic [LANES-1:0][5:0] total_n;

  // Join history and this clock
  // Code bit 0 depends on the NRZ level before the gate, so it counts as erased.
  assign span_code  = {in_code, hist_code};
  assign span_erase = {
    in_erase[LANES-1:1], in_erase[0] || in_start, in_start ? {HIST{1'b1}} : hist_erase
  };

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hist_code  <= '0;
      hist_erase <= '1;
    end else if (in_valid) begin
      hist_code  <= span_code[SPAN-1-:HIST];
      hist_erase <= span_erase[SPAN-1-:HIST];
    end
  end

  // Form transition bits
  assign span_trans = span_code[SPAN-1:1] ^ span_code[SPAN-2:0];
  assign span_trans_erase = span_erase[SPAN-1:1] | span_erase[SPAN-2:0];

  // Count mismatches per group of eight
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int g = 0; g < GROUPS; g++) begin
        part_a[i][g] = '0;
        part_b[i][g] = '0;
        part_n[i][g] = '0;
        for (int k = 8 * g; k < 8 * g + 8; k++) begin
          if (!span_trans_erase[i+k]) begin
            part_n[i][g] = part_n[i][g] + 4'd1;
            part_a[i][g] = part_a[i][g] + 4'(span_trans[i+k] ^ SYNC_DIFF_A[SYNC_BITS-1-k]);
            part_b[i][g] = part_b[i][g] + 4'(span_trans[i+k] ^ SYNC_DIFF_B[SYNC_BITS-1-k]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_part_a <= '0;
      sum_part_b <= '0;
      sum_part_n <= '0;
    end else begin
      sum_part_a <= part_a;
      sum_part_b <= part_b;
      sum_part_n <= part_n;
    end
  end

  // Add the groups
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      total_a[i] = '0;
      total_b[i] = '0;
      total_n[i] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        total_a[i] = total_a[i] + 6'(sum_part_a[i][g]);
        total_b[i] = total_b[i] + 6'(sum_part_b[i][g]);
        total_n[i] = total_n[i] + 6'(sum_part_n[i][g]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      dist_a <= '0;
      dist_b <= '0;
      known  <= '0;
    end else begin
      dist_a <= total_a;
      dist_b <= total_b;
      known  <= total_n;
    end
  end

  // Compare with the zone limits
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hit_a <= '0;
      hit_b <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        hit_a[i] <= (dist_a[i] <= max_distance) && (known[i] >= min_bits);
        hit_b[i] <= (dist_b[i] <= max_distance) && (known[i] >= min_bits);
      end
    end
  end

endmodule
