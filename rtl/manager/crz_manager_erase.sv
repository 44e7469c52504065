// Erasure pointer engine

module crz_manager_erase #(
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS,
    parameter int unsigned Z = crz_pkg::LDPC_Z
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic [1:0] start_slot,
    input logic start_ap,
    input logic [4:0] start_count,
    input crz_pkg::crz_erase_range_t [crz_pkg::ERASE_RANGES-1:0] start_ranges,
    output logic busy,
    output logic [1:0] slot,
    output logic ap,
    output logic done,
    output logic mem_en,
    output logic mem_we,
    output logic [SLOTS-1:0] llr_info_sel,
    output logic [SLOTS-1:0] llr_parity_sel,
    output logic [crz_pkg::LDPC_COL_W-1:0] mem_col,
    output logic [Z-1:0][crz_pkg::LLR_W-1:0] mem_wdata,
    input logic [Z-1:0][crz_pkg::LLR_W-1:0] mem_rdata
);
  import crz_pkg::*;

  localparam int unsigned GUARD = 8;
  localparam int unsigned LANE_W = $clog2(Z);
  localparam int unsigned SHORTEN = LDPC_SHORTEN * Z / LDPC_Z;
  localparam int unsigned FIELD_BITS = LDPC_COLS * Z - SHORTEN;
  localparam int unsigned FIELD_BLOCKS = BLOCKS * Z / LDPC_Z;
  localparam int unsigned POS_MAX = FIELD_BITS - 1;
  localparam int unsigned TAIL_START = FIELD_BLOCKS * BLOCK_BITS;
  localparam int unsigned INFO_BASE = SHORTEN;
  localparam int unsigned PARITY_BASE = LDPC_INFO_COLS * Z;
  localparam int unsigned SEGMENT = MOD_OUT_W + PARITY_GROUP;
  localparam int unsigned GROUPS = BLOCK_CODEWORDS - 1;
  // Reciprocals of the block and segment lengths, exact for every data bit position
  localparam int unsigned BLOCK_RECIP = 55554;
  localparam int unsigned BLOCK_SHIFT = 24;
  localparam int unsigned SEGMENT_RECIP = 27595;
  localparam int unsigned SEGMENT_SHIFT = 19;
  localparam int unsigned EDGE_W = 17;
  localparam int unsigned STEP_W = 3;

  typedef enum logic [2:0] {
    ERASE_IDLE,
    ERASE_CONVERT,
    ERASE_READ,
    ERASE_HOLD,
    ERASE_WRITE,
    ERASE_NEXT,
    ERASE_DONE
  } erase_state_e;

  erase_state_e                                    state;
  crz_erase_range_t [ERASE_RANGES-1:0]             ranges;
  logic             [             4:0]             count;
  logic             [             4:0]             range;
  logic             [      STEP_W-1:0]             step;

  // Two ends of the widened range: first bit and one past the last bit
  logic             [             1:0][EDGE_W-1:0] edge_pos;
  logic             [             1:0]             edge_tail;
  logic             [             1:0][       7:0] edge_block;
  logic             [             1:0][       8:0] edge_offset;
  logic             [             1:0][       4:0] edge_segment;
  logic             [             1:0][       4:0] edge_bit;
  logic             [             1:0][EDGE_W-1:0] info_rank;
  logic             [             1:0][EDGE_W-1:0] parity_rank;

  // Codeword runs of the range and the column walk
  logic             [      EDGE_W-1:0]             run_first;
  logic             [      EDGE_W-1:0]             run_last;
  logic                                            run_parity;
  logic             [  LDPC_COL_W-1:0]             column;
  logic             [           Z-1:0][ LLR_W-1:0] held;
  logic             [           Z-1:0]             lane_erase;
  logic                                            access_next;
  logic                                            parity_next;

  function automatic logic [EDGE_W-1:0] widen_first(input logic [EDGE_W-2:0] first);
    return (EDGE_W'(first) < EDGE_W'(GUARD)) ? '0 : EDGE_W'(first) - EDGE_W'(GUARD);
  endfunction

  function automatic logic [EDGE_W-1:0] widen_end(input logic [EDGE_W-2:0] last);
    return (EDGE_W'(last) + EDGE_W'(GUARD) >= EDGE_W'(POS_MAX)) ? EDGE_W'(FIELD_BITS) :
        EDGE_W'(last) + EDGE_W'(GUARD + 1);
  endfunction

  // Zero the lanes of this column that lie in the run
  always_comb begin
    logic [LANE_W-1:0] low;
    logic [LANE_W-1:0] high;
    low  = (column == LDPC_COL_W'(run_first >> LANE_W)) ? run_first[LANE_W-1:0] : '0;
    high = (column == LDPC_COL_W'(run_last >> LANE_W)) ? run_last[LANE_W-1:0] : '1;
    for (int l = 0; l < int'(Z); l++) begin
      lane_erase[l] = (LANE_W'(l) >= low) && (LANE_W'(l) <= high);
      mem_wdata[l]  = lane_erase[l] ? '0 : held[l];
    end
  end

  // Find the buffer access of the next clock, and which half of the LLR slot it takes
  always_comb begin
    access_next = 1'b0;
    parity_next = run_parity;
    case (state)
      ERASE_CONVERT: begin
        access_next = (step > STEP_W'(5)) && !(info_rank[1] <= info_rank[0]);
        parity_next = 1'b0;
      end
      ERASE_HOLD: access_next = 1'b1;
      ERASE_WRITE: access_next = column != LDPC_COL_W'(run_last >> LANE_W);
      ERASE_NEXT: begin
        access_next = !run_parity && parity_rank[1] > parity_rank[0];
        parity_next = 1'b1;
      end
      default: ;
    endcase
  end

  // Register the buffer strobes and the LLR macro selects a clock ahead
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mem_en <= 1'b0;
      mem_we <= 1'b0;
      llr_info_sel <= '0;
      llr_parity_sel <= '0;
    end else begin
      mem_en <= access_next;
      mem_we <= state == ERASE_HOLD;
      for (int s = 0; s < int'(SLOTS); s++) begin
        llr_info_sel[s]   <= access_next && !ap && slot == 2'(s) && !parity_next;
        llr_parity_sel[s] <= access_next && !ap && slot == 2'(s) && parity_next;
      end
    end
  end

  assign mem_col = column;
  assign busy = (state != ERASE_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= ERASE_IDLE;
      ranges <= '0;
      count <= '0;
      range <= '0;
      step <= '0;
      slot <= '0;
      ap <= 1'b0;
      done <= 1'b0;
      edge_pos <= '0;
      edge_tail <= '0;
      edge_block <= '0;
      edge_offset <= '0;
      edge_segment <= '0;
      edge_bit <= '0;
      info_rank <= '0;
      parity_rank <= '0;
      run_first <= '0;
      run_last <= '0;
      run_parity <= 1'b0;
      column <= '0;
      held <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        ERASE_IDLE: begin
          if (start) begin
            slot <= start_slot;
            ap <= start_ap;
            ranges <= start_ranges;
            count <= start_count;
            range <= '0;
            step <= '0;
            state <= (start_count == '0) ? ERASE_DONE : ERASE_CONVERT;
          end
        end

        // Find the info and parity ranks of both ends, one stage per clock
        ERASE_CONVERT: begin
          step <= step + STEP_W'(1);
          case (step)
            3'd0: begin
              edge_pos[0] <= widen_first(ranges[range].first);
              edge_pos[1] <= widen_end(ranges[range].last);
            end
            3'd1: begin
              for (int e = 0; e < 2; e++) begin
                logic [EDGE_W+BLOCK_SHIFT-1:0] product;
                product = (EDGE_W + BLOCK_SHIFT)'(edge_pos[e]) * (EDGE_W + BLOCK_SHIFT)'(BLOCK_RECIP);
                edge_tail[e]  <= edge_pos[e] >= EDGE_W'(TAIL_START);
                edge_block[e] <= 8'(product >> BLOCK_SHIFT);
              end
            end
            3'd2: begin
              for (int e = 0; e < 2; e++) begin
                edge_offset[e] <= 9'(edge_pos[e] - EDGE_W'(edge_block[e]) * EDGE_W'(BLOCK_BITS));
              end
            end
            3'd3: begin
              for (int e = 0; e < 2; e++) begin
                logic [8+SEGMENT_SHIFT:0] product;
                product = (9 + SEGMENT_SHIFT)'(edge_offset[e]) * (9 + SEGMENT_SHIFT)'(SEGMENT_RECIP);
                edge_segment[e] <= 5'(product >> SEGMENT_SHIFT);
              end
            end
            3'd4: begin
              for (int e = 0; e < 2; e++) begin
                edge_bit[e] <= 5'(edge_offset[e] - 9'(edge_segment[e]) * 9'(SEGMENT));
              end
            end
            3'd5: begin
              for (int e = 0; e < 2; e++) begin
                logic [EDGE_W-1:0] codeword;
                logic [EDGE_W-1:0] group;
                codeword = EDGE_W'(edge_block[e]) * EDGE_W'(BLOCK_CODEWORDS) + EDGE_W'(edge_segment[e]);
                group = EDGE_W'(edge_block[e]) * EDGE_W'(GROUPS) + EDGE_W'(edge_segment[e]);
                if (edge_tail[e]) begin
                  info_rank[e] <= EDGE_W'(FIELD_BLOCKS * BLOCK_CODEWORDS * MOD_OUT_W) + edge_pos[e] -
                      EDGE_W'(TAIL_START);
                  parity_rank[e] <= EDGE_W'(LDPC_ROWS * Z);
                end else if (edge_bit[e] >= 5'(MOD_OUT_W)) begin
                  info_rank[e] <= (codeword + EDGE_W'(1)) * EDGE_W'(MOD_OUT_W);
                  parity_rank[e] <= group * EDGE_W'(PARITY_GROUP) + EDGE_W'(edge_bit[e]) -
                      EDGE_W'(MOD_OUT_W);
                end else begin
                  info_rank[e]   <= codeword * EDGE_W'(MOD_OUT_W) + EDGE_W'(edge_bit[e]);
                  parity_rank[e] <= group * EDGE_W'(PARITY_GROUP);
                end
              end
            end
            default: begin

              // Start with the info run of the range
              run_parity <= 1'b0;
              run_first <= EDGE_W'(INFO_BASE) + info_rank[0];
              run_last <= EDGE_W'(INFO_BASE) + info_rank[1] - EDGE_W'(1);
              column <= LDPC_COL_W'((EDGE_W'(INFO_BASE) + info_rank[0]) >> LANE_W);
              state <= (info_rank[1] <= info_rank[0]) ? ERASE_NEXT : ERASE_READ;
            end
          endcase
        end

        // Read, mask and write back one column
        ERASE_READ: state <= ERASE_HOLD;
        ERASE_HOLD: begin
          held  <= mem_rdata;
          state <= ERASE_WRITE;
        end
        ERASE_WRITE: begin
          if (column == LDPC_COL_W'(run_last >> LANE_W)) begin
            state <= ERASE_NEXT;
          end else begin
            column <= column + LDPC_COL_W'(1);
            state  <= ERASE_READ;
          end
        end

        // Go on to the parity run, then to the next range
        ERASE_NEXT: begin
          if (!run_parity && parity_rank[1] > parity_rank[0]) begin
            run_parity <= 1'b1;
            run_first <= EDGE_W'(PARITY_BASE) + parity_rank[0];
            run_last <= EDGE_W'(PARITY_BASE) + parity_rank[1] - EDGE_W'(1);
            column <= LDPC_COL_W'((EDGE_W'(PARITY_BASE) + parity_rank[0]) >> LANE_W);
            state <= ERASE_READ;
          end else if (range + 5'd1 < count) begin
            range <= range + 5'd1;
            step  <= '0;
            state <= ERASE_CONVERT;
          end else begin
            state <= ERASE_DONE;
          end
        end

        default: begin
          done  <= 1'b1;
          state <= ERASE_IDLE;
        end
      endcase
    end
  end

endmodule
