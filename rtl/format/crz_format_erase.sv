// Erasure range builder

module crz_format_erase #(
    parameter int unsigned LANES   = 8,
    parameter int unsigned ENTRY_W = 4
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  clear,
    input  logic                                                  in_valid,
    input  logic                                                  in_first,
    input  logic                                                  in_last,
    input  logic                      [                LANES-1:0] in_erase,
    input  logic                      [       crz_pkg::POS_W-1:0] in_fbase,
    input  logic                                                  in_full,
    input  logic                      [              ENTRY_W-1:0] in_entry,
    output logic                                                  done,
    output logic                                                  done_full,
    output logic                      [              ENTRY_W-1:0] done_entry,
    output logic                      [                     13:0] erased_bits,
    output logic                      [                      4:0] range_count,
    output crz_pkg::crz_erase_range_t [crz_pkg::ERASE_RANGES-1:0] ranges
);
  import crz_pkg::*;

  localparam int unsigned PS_W = $clog2(LANES + 1);
  localparam int unsigned RANK_W = 6;
  localparam logic [13:0] ERASED_MAX = '1;

  logic             [       LANES-1:0]             data_erase;
  logic             [       LANES-1:0]             run_start;
  logic             [       LANES-1:0][ POS_W-1:0] data_pos;
  logic             [       LANES-1:0][  PS_W-1:0] prefix;
  logic                                            prev_erase;

  logic                                            stage_valid;
  logic                                            stage_first;
  logic                                            stage_last;
  logic                                            stage_full;
  logic             [     ENTRY_W-1:0]             stage_entry;
  logic             [       LANES-1:0]             stage_erase;
  logic             [       LANES-1:0]             stage_start;
  logic             [       LANES-1:0][ POS_W-1:0] stage_pos;
  logic             [       LANES-1:0][  PS_W-1:0] stage_prefix;

  logic             [             4:0]             runs;
  logic             [             4:0]             runs_in;
  logic             [            13:0]             erased_in;
  logic             [       LANES-1:0][RANK_W-1:0] rank;
  logic             [       LANES-1:0][RANK_W-1:0] slot_index;
  logic             [        PS_W-1:0]             lane_erased;
  logic             [      RANK_W-1:0]             runs_sum;
  logic             [            14:0]             erased_sum;

  crz_erase_range_t [ERASE_RANGES-1:0]             ranges_in;
  crz_erase_range_t [ERASE_RANGES-1:0]             ranges_next;

  // Keep erased data bits only
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [POS_W-1:0] fpos;
      fpos = in_fbase + POS_W'(i);
      data_pos[i] = fpos - POS_W'(FRAME_LEAD);
      data_erase[i] = in_valid && in_erase[i] && (fpos >= POS_W'(FRAME_LEAD)) &&
          (fpos < POS_W'(FRAME_LEAD + DATA_BITS));
    end
  end

  // Find run starts and their order in the clock
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (i == 0) begin
        run_start[i] = data_erase[0] && !(prev_erase && !in_first);
        prefix[i] = PS_W'(run_start[0]);
      end else begin
        run_start[i] = data_erase[i] && !data_erase[i-1];
        prefix[i] = prefix[i-1] + PS_W'(run_start[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prev_erase <= 1'b0;
      stage_valid <= 1'b0;
      stage_first <= 1'b0;
      stage_last <= 1'b0;
      stage_full <= 1'b0;
      stage_entry <= '0;
      stage_erase <= '0;
      stage_start <= '0;
      stage_pos <= '0;
      stage_prefix <= '0;
    end else begin
      stage_valid <= in_valid;
      stage_first <= in_valid && in_first;
      stage_last  <= in_valid && in_last;
      if (in_valid) begin
        prev_erase <= data_erase[LANES-1];
        stage_full <= in_full;
        stage_entry <= in_entry;
        stage_erase <= data_erase;
        stage_start <= run_start;
        stage_pos <= data_pos;
        stage_prefix <= prefix;
      end
    end
  end

  // Place each erased bit in its range
  assign runs_in   = stage_first ? '0 : runs;
  assign erased_in = stage_first ? '0 : erased_bits;
  assign ranges_in = stage_first ? '0 : ranges;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      rank[i] = RANK_W'(runs_in) + RANK_W'(stage_prefix[i]);
      slot_index[i] = (rank[i] > RANK_W'(ERASE_RANGES)) ? RANK_W'(ERASE_RANGES - 1) :
          rank[i] - RANK_W'(1);
    end
  end

  always_comb begin
    ranges_next = ranges_in;
    for (int i = 0; i < LANES; i++) begin
      if (stage_start[i] && rank[i] <= RANK_W'(ERASE_RANGES)) begin
        ranges_next[slot_index[i]].first = stage_pos[i];
      end
      if (stage_erase[i]) begin
        ranges_next[slot_index[i]].last = stage_pos[i];
      end
    end
  end

  // Count runs and erased bits
  always_comb begin
    lane_erased = '0;
    for (int i = 0; i < LANES; i++) lane_erased = lane_erased + PS_W'(stage_erase[i]);
    runs_sum   = RANK_W'(runs_in) + RANK_W'(stage_prefix[LANES-1]);
    erased_sum = 15'(erased_in) + 15'(lane_erased);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      runs <= '0;
      erased_bits <= '0;
      ranges <= '0;
      done <= 1'b0;
      done_full <= 1'b0;
      done_entry <= '0;
    end else begin
      done <= stage_last;
      if (stage_valid) begin
        runs <= (runs_sum > RANK_W'(ERASE_RANGES)) ? 5'(ERASE_RANGES) : runs_sum[4:0];
        erased_bits <= (erased_sum > 15'(ERASED_MAX)) ? ERASED_MAX : erased_sum[13:0];
        ranges <= ranges_next;
      end
      if (stage_last) begin
        done_full  <= stage_full;
        done_entry <= stage_entry;
      end
    end
  end

  assign range_count = runs;

endmodule
