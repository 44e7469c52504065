// Sector encoder: modulation code and systematic LDPC parity

module crz_write_encoder
  import crz_pkg::*;
  import crz_write_pkg::*;
  import crz_ldpc_code_pkg::LDPC_SHIFT;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   abort,
    input  logic                   word_valid,
    input  logic [      AXI_W-1:0] word_data,
    output logic                   busy,
    output logic                   done,
    output logic                   code_we,
    output logic [CODE_ADDR_W-1:0] code_addr,
    output logic [2*MOD_OUT_W-1:0] code_wdata,
    output logic                   row_re,
    output logic [      ROW_W-1:0] row_raddr,
    input  logic [     LDPC_Z-1:0] row_rdata,
    output logic                   row_we,
    output logic [      ROW_W-1:0] row_waddr,
    output logic [     LDPC_Z-1:0] row_wdata
);

  localparam int unsigned PAIR_BITS = 2 * MOD_OUT_W;
  localparam int unsigned PAIRS = MOD_WORDS / 2;
  localparam int unsigned FILL_W = $clog2(LDPC_Z);
  localparam int unsigned COL_W = $clog2(LDPC_INFO_COLS);
  localparam int unsigned DRAIN_CLOCKS = MOD_OUT_W + 2;

  typedef enum logic [2:0] {
    IDLE,
    RUN,
    FLUSH,
    PARITY,
    DRAIN
  } state_e;

  state_e                             state;
  logic        [     CODE_ADDR_W-1:0] pair_count;
  logic        [                 4:0] step;
  logic        [                 4:0] drain_count;

  logic                               mod_valid    [2];
  logic        [       MOD_OUT_W-1:0] mod_code     [2];
  logic        [       PAIR_BITS-1:0] pair_bits;
  logic                               pair_valid;

  logic        [          LDPC_Z-1:0] fill_bits;
  logic        [          FILL_W-1:0] fill;
  logic        [LDPC_Z+PAIR_BITS-1:0] merged;
  logic        [            FILL_W:0] fill_sum;
  logic        [           COL_W-1:0] col;

  logic                               block_done;
  logic        [          LDPC_Z-1:0] block;
  col_rows_t                          block_rows;
  col_shifts_t                        block_shifts;

  logic                               update_valid;
  logic        [                 1:0] update_index;
  logic        [          LDPC_Z-1:0] rotated;
  logic        [       LDPC_ROWS-1:0] row_touched;
  logic                               read_blank;
  logic        [          LDPC_Z-1:0] row_value;
  logic        [          LDPC_Z-1:0] syndrome_sum;
  logic        [          LDPC_Z-1:0] check_row;

  logic                               solving;
  logic        [          LDPC_Z-1:0] parity_first;
  logic        [          LDPC_Z-1:0] parity_last;
  logic        [          LDPC_Z-1:0] parity_next;
  logic                               row_check_ok;
  logic        [         SHIFT_W-1:0] parity_shift;

  // Shift of the first parity column at rows 0 and 14
  assign parity_shift = SHIFT_W'(LDPC_SHIFT[0][LDPC_INFO_COLS]);

  // Encode the two halves of a word, u[32n] first
  for (genvar h = 0; h < 2; h++) begin : g_mod
    logic [MOD_IN_W-1:0] half;

    always_comb begin
      for (int i = 0; i < MOD_IN_W; i++) half[MOD_IN_W-1-i] = word_data[h*MOD_IN_W+i];
    end

    crz_mod_encoder u_mod_encoder (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (word_valid),
        .in_word  (half),
        .out_valid(mod_valid[h]),
        .out_code (mod_code[h])
    );
  end

  // Lay the pair out in recording order
  always_comb begin
    for (int i = 0; i < MOD_OUT_W; i++) begin
      pair_bits[i]           = mod_code[0][MOD_OUT_W-1-i];
      pair_bits[MOD_OUT_W+i] = mod_code[1][MOD_OUT_W-1-i];
    end
  end

  assign pair_valid = mod_valid[0] && state == RUN;

  // Store the pair for the serializer
  assign code_we    = pair_valid;
  assign code_addr  = pair_count;
  assign code_wdata = {mod_code[0], mod_code[1]};

  // Append the pair to the current block column
  assign merged   = (LDPC_Z + PAIR_BITS)'(fill_bits) | ((LDPC_Z + PAIR_BITS)'(pair_bits) << fill);
  assign fill_sum = (FILL_W + 1)'(fill) + (FILL_W + 1)'(PAIR_BITS);

  assign block_done = pair_valid && fill_sum[FILL_W];

  always_ff @(posedge clk) begin
    if (!rst_n || state == IDLE || state == DRAIN) begin
      fill_bits  <= '0;
      fill       <= FILL_W'(LDPC_SHORTEN);
      col        <= '0;
      pair_count <= '0;
    end else if (pair_valid) begin
      pair_count <= pair_count + 1'b1;
      if (fill_sum[FILL_W]) begin
        fill_bits <= LDPC_Z'(merged >> LDPC_Z);
        col       <= col + 1'b1;
      end else begin
        fill_bits <= merged[LDPC_Z-1:0];
      end
      fill <= fill_sum[FILL_W-1:0];
    end
  end

  // Look up the three circulants of the column
  col_rows_t   col_rows;
  col_shifts_t col_shifts;

  always_comb begin
    int unsigned found;
    int          shift;
    col_rows   = '0;
    col_shifts = '0;
    found      = 0;
    for (int r = 0; r < LDPC_ROWS; r++) begin
      shift = LDPC_SHIFT[r][col];
      if (shift >= 0 && found < COL_WEIGHT) begin
        col_rows[found]   = ROW_W'(r);
        col_shifts[found] = SHIFT_W'(shift);
        found++;
      end
    end
  end

  // Keep the finished column, and move its next circulant to the front after each update
  always_ff @(posedge clk) begin
    if (block_done) begin
      block        <= merged[LDPC_Z-1:0];
      block_rows   <= col_rows;
      block_shifts <= col_shifts;
    end else if (update_valid) begin
      block_rows   <= block_rows >> ROW_W;
      block_shifts <= block_shifts >> SHIFT_W;
    end
  end

  // Add the three circulants of a finished column to their syndrome rows, one per clock. Each
  // row is read, updated and written back through the row RAM, and the next column comes at
  // least 7 clocks later, so an update never reads a row that is still being written.
  always_ff @(posedge clk) begin
    if (!rst_n || state == IDLE || state == DRAIN) begin
      update_valid <= 1'b0;
      update_index <= '0;
    end else if (block_done) begin
      update_valid <= 1'b1;
      update_index <= '0;
    end else if (update_valid) begin
      update_valid <= update_index != 2'(COL_WEIGHT - 1);
      update_index <= update_index + 1'b1;
    end
  end

  assign rotated = rotate(block, block_shifts[0]);

  // Read a row as zero until the sector first writes it
  always_ff @(posedge clk) begin
    if (row_re) read_blank <= !row_touched[row_raddr];
  end

  assign row_value = read_blank ? '0 : row_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n || state == IDLE || state == DRAIN) begin
      row_touched  <= '0;
      syndrome_sum <= '0;
      check_row    <= '0;
    end else if (update_valid) begin
      row_touched[block_rows[0]] <= 1'b1;
      syndrome_sum <= syndrome_sum ^ rotated;
      if (block_rows[0] == ROW_W'(LDPC_ROWS - 1)) check_row <= check_row ^ rotated;
    end
  end

  // Solve the dual-diagonal parity, one block per clock. Step k reads syndrome row k for the
  // next step and writes parity block k over row k - 1, which it has just used.
  assign solving = state == PARITY;

  always_comb begin
    if (step == 0) begin
      parity_next = syndrome_sum;
    end else if (step == 1) begin
      parity_next = row_value ^ rotate(parity_first, parity_shift);
    end else if (step == 5'd8) begin
      parity_next = row_value ^ parity_last ^ parity_first;
    end else begin
      parity_next = row_value ^ parity_last;
    end
  end

  always_ff @(posedge clk) begin
    if (solving) begin
      if (step == 0) parity_first <= parity_next;
      parity_last <= parity_next;
    end
  end

  assign row_check_ok = (check_row ^ rotate(parity_first, parity_shift) ^ parity_last) == '0;

  // Share the row RAM between the column updates and the parity solution
  always_comb begin
    if (solving) begin
      row_re    = step < 5'(LDPC_ROWS - 1);
      row_raddr = ROW_W'(step);
      row_we    = 1'b1;
      row_waddr = parity_row(PARITY_ADDR_W'(step));
      row_wdata = parity_next;
    end else begin
      row_re    = block_done || (update_valid && update_index != 2'(COL_WEIGHT - 1));
      row_raddr = block_done ? col_rows[0] : block_rows[1];
      row_we    = update_valid;
      row_waddr = block_rows[0];
      row_wdata = row_value ^ rotated;
    end
  end

  // Sequence one sector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= IDLE;
      step        <= '0;
      drain_count <= '0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      if (abort) begin
        state       <= DRAIN;
        drain_count <= 5'(DRAIN_CLOCKS);
      end else begin
        case (state)
          IDLE: begin
            step <= '0;
            if (word_valid) state <= RUN;
          end
          RUN: begin
            if (pair_valid && pair_count == CODE_ADDR_W'(PAIRS - 1)) state <= FLUSH;
          end
          FLUSH: begin
            if (!update_valid || update_index == 2'(COL_WEIGHT - 1)) state <= PARITY;
          end
          PARITY: begin
            step <= step + 1'b1;
            if (step == 5'(LDPC_ROWS - 1)) begin
              state <= IDLE;
              done  <= 1'b1;
            end
          end
          default: begin
            drain_count <= drain_count - 1'b1;
            if (drain_count == '0) state <= IDLE;
          end
        endcase
      end
    end
  end

  assign busy = state != IDLE;

endmodule
