// Sector serializer, precoder and precompensation

module crz_write_serializer
  import crz_pkg::*;
  import crz_write_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,
    input  logic                                    stop,
    input  logic [              7:0][PRECOMP_W-1:0] precomp_table,
    input  logic                                    precomp_enable,
    output logic                                    code_re,
    output logic [  CODE_ADDR_W-1:0]                code_addr,
    input  logic [  2*MOD_OUT_W-1:0]                code_rdata,
    output logic                                    parity_re,
    input  logic                                    parity_ready,
    output logic [PARITY_ADDR_W-1:0]                parity_addr,
    input  logic [       LDPC_Z-1:0]                parity_rdata,
    output logic                                    busy,
    output logic                                    last,
    output logic [        LANES-1:0]                wr_nrz,
    output logic [        LANES-1:0][PRECOMP_W-1:0] wr_precomp,
    output logic                                    wr_enable
);

  localparam int unsigned POS_BITS = 16;
  localparam int unsigned DATA_END = DATA_OFFSET + DATA_BITS;
  localparam int unsigned QUEUE_BITS = 64;
  localparam int unsigned COUNT_W = $clog2(QUEUE_BITS + 1);
  localparam int unsigned PUSH_ROOM = QUEUE_BITS - MOD_OUT_W;
  localparam int unsigned CW_DEPTH = 4;
  localparam int unsigned ITEMS = 2 * BLOCK_CODEWORDS - 1;
  localparam int unsigned GROUPS_PER_WORD = LDPC_Z / PARITY_GROUP;

  // Generation stage
  logic                active;
  logic [POS_BITS-1:0] position;
  logic                final_chunk;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      active   <= 1'b0;
      position <= '0;
    end else if (start) begin
      active   <= 1'b1;
      position <= '0;
    end else if (active) begin
      position <= position + POS_BITS'(LANES);
      if (final_chunk) active <= 1'b0;
    end
  end

  assign final_chunk = position + POS_BITS'(LANES) >= POS_BITS'(SECTOR_BITS);

  // Fetch codeword pairs ahead of the data field
  logic [   CW_DEPTH-1:0][MOD_OUT_W-1:0] cw_fifo;
  logic [            2:0]                cw_count;
  logic                                  cw_inflight;
  logic [CODE_ADDR_W-1:0]                cw_read_addr;
  logic                                  cw_pop;

  assign code_re   = active && !cw_inflight && cw_count <= 3'(CW_DEPTH - 2) &&
      cw_read_addr != CODE_ADDR_W'(CODE_WORDS);
  assign code_addr = cw_read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || stop || start) begin
      cw_count     <= '0;
      cw_inflight  <= 1'b0;
      cw_read_addr <= '0;
    end else begin
      cw_inflight <= code_re;
      if (code_re) cw_read_addr <= cw_read_addr + 1'b1;
      case ({
        cw_inflight, cw_pop
      })
        2'b10:   cw_count <= cw_count + 3'd2;
        2'b11:   cw_count <= cw_count + 3'd1;
        2'b01:   cw_count <= cw_count - 3'd1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    logic [CW_DEPTH-1:0][MOD_OUT_W-1:0] shifted;
    logic [2:0] base;
    shifted = cw_fifo;
    base = cw_count;
    if (cw_pop) begin
      for (int i = 0; i < CW_DEPTH - 1; i++) shifted[i] = shifted[i+1];
      base = base - 3'd1;
    end
    if (cw_inflight) begin
      shifted[base[1:0]]      = code_rdata[2*MOD_OUT_W-1:MOD_OUT_W];
      shifted[base[1:0]+2'd1] = code_rdata[MOD_OUT_W-1:0];
    end
    cw_fifo <= shifted;
  end

  // Keep the current parity block and the next one. A read waits while the encoder holds the RAM
  // read port, which the spare block covers.
  logic [       LDPC_Z-1:0] parity_word;
  logic [       LDPC_Z-1:0] parity_spare;
  logic [PARITY_ADDR_W-1:0] parity_read_addr;
  logic                     parity_inflight;
  logic                     parity_loaded;
  logic                     spare_loaded;
  logic [              6:0] group_in_word;
  logic                     group_pop;
  logic                     word_spent;
  logic                     parity_take;

  assign word_spent = group_pop && group_in_word == 7'(GROUPS_PER_WORD - 1);
  assign parity_re   = active && !parity_inflight && !(parity_loaded && spare_loaded) &&
      parity_read_addr != PARITY_ADDR_W'(PARITY_WORDS);
  assign parity_addr = parity_read_addr;
  assign parity_take = parity_re && parity_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || stop || start) begin
      parity_read_addr <= '0;
      parity_inflight  <= 1'b0;
      parity_loaded    <= 1'b0;
      spare_loaded     <= 1'b0;
      group_in_word    <= '0;
    end else begin
      parity_inflight <= parity_take;
      if (parity_take) parity_read_addr <= parity_read_addr + 1'b1;
      if (group_pop) group_in_word <= group_in_word + 1'b1;
      if (parity_inflight && !parity_loaded) parity_loaded <= 1'b1;
      else if (parity_inflight) spare_loaded <= 1'b1;
      else if (word_spent) spare_loaded <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (word_spent) parity_word <= parity_spare;
    else if (group_pop) parity_word <= parity_word >> PARITY_GROUP;
    if (parity_inflight) begin
      if (!parity_loaded) parity_word <= parity_rdata;
      else parity_spare <= parity_rdata;
    end
  end

  // Walk the blocks: codeword, parity group, codeword, ..., then the last two codewords
  logic [           7:0] block_index;
  logic [           4:0] item;
  logic                  items_done;
  logic                  want_codeword;
  logic                  push;
  logic [ MOD_OUT_W-1:0] push_bits;
  logic [   COUNT_W-1:0] push_len;

  logic [QUEUE_BITS-1:0] queue;
  logic [   COUNT_W-1:0] queue_count;
  logic [   COUNT_W-1:0] pop;
  logic [   COUNT_W-1:0] kept;

  assign want_codeword = block_index == 8'(BLOCKS) || !item[0];
  assign kept = queue_count - pop;
  assign push = active && !items_done && kept <= COUNT_W'(PUSH_ROOM) &&
      (want_codeword ? cw_count != 0 : parity_loaded);
  assign cw_pop = push && want_codeword;
  assign group_pop = push && !want_codeword;

  always_comb begin
    push_bits = '0;
    push_len  = '0;
    if (want_codeword) begin
      for (int i = 0; i < MOD_OUT_W; i++) push_bits[i] = cw_fifo[0][MOD_OUT_W-1-i];
      push_len = COUNT_W'(MOD_OUT_W);
    end else begin
      push_bits[PARITY_GROUP-1:0] = parity_word[PARITY_GROUP-1:0];
      push_len = COUNT_W'(PARITY_GROUP);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop || start) begin
      block_index <= '0;
      item        <= '0;
      items_done  <= 1'b0;
    end else if (push) begin
      if (block_index == 8'(BLOCKS)) begin
        item <= item + 1'b1;
        if (item == 5'(TAIL_CODEWORDS - 1)) items_done <= 1'b1;
      end else if (item == 5'(ITEMS - 1)) begin
        item        <= '0;
        block_index <= block_index + 1'b1;
      end else begin
        item <= item + 1'b1;
      end
    end
  end

  // Pick every lane's code bit
  logic [LANES-1:0] code_bits;
  logic [LANES-1:0] in_sector;

  always_comb begin
    pop = '0;
    for (int i = 0; i < LANES; i++) begin
      int unsigned k;
      k = int'(position) + i;
      in_sector[i] = k < SECTOR_BITS;
      code_bits[i] = k[0] && k < SECTOR_BITS;
      if (k >= SYNC_A_OFFSET && k < SYNC_A_OFFSET + SYNC_BITS) begin
        code_bits[i] = SYNC_MARK_A[SYNC_BITS-1-(k-SYNC_A_OFFSET)];
      end
      if (k >= SYNC_B_OFFSET && k < SYNC_B_OFFSET + SYNC_BITS) begin
        code_bits[i] = SYNC_MARK_B[SYNC_BITS-1-(k-SYNC_B_OFFSET)];
      end
      if (k >= DATA_OFFSET && k < DATA_END) begin
        code_bits[i] = queue[i];
        pop = pop + 1'b1;
      end
    end
    if (!active) pop = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop || start) begin
      queue_count <= '0;
      queue       <= '0;
    end else begin
      queue_count <= kept + (push ? push_len : '0);
      queue <= (queue >> pop) | (push ? QUEUE_BITS'(push_bits) << kept : '0);
    end
  end

  // Precode stage
  logic                            coded_valid;
  logic                            coded_last;
  logic [LANES-1:0]                coded_bits;
  logic [LANES-1:0]                coded_in_sector;
  logic                            nrz_prev;
  logic [      2:0]                code_history;
  logic [LANES-1:0]                nrz_bits;
  logic [LANES-1:0][PRECOMP_W-1:0] precomp_codes;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      coded_valid <= 1'b0;
      coded_last  <= 1'b0;
    end else begin
      coded_valid <= active;
      coded_last  <= active && final_chunk;
    end
  end

  always_ff @(posedge clk) begin
    coded_bits      <= code_bits;
    coded_in_sector <= in_sector;
  end

  logic       nrz_last;
  logic [2:0] history_last;

  always_comb begin
    logic       x_value;
    logic [2:0] history;
    x_value = nrz_prev;
    history = code_history;
    for (int i = 0; i < LANES; i++) begin
      x_value = coded_bits[i] ^ x_value;
      nrz_bits[i] = x_value && coded_in_sector[i];
      precomp_codes[i] = (coded_bits[i] && precomp_enable) ? precomp_table[history] : '0;
      history = {history[1:0], coded_bits[i]};
    end
    nrz_last     = x_value;
    history_last = history;
  end

  // Restart the precoder and pattern history at every sector
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      nrz_prev     <= 1'b0;
      code_history <= '0;
    end else if (coded_valid) begin
      nrz_prev     <= nrz_last;
      code_history <= history_last;
    end
  end

  // Drive the write port
  always_ff @(posedge clk) begin
    if (!rst_n || stop || !coded_valid) begin
      wr_enable  <= 1'b0;
      wr_nrz     <= '0;
      wr_precomp <= '0;
    end else begin
      wr_enable  <= 1'b1;
      wr_nrz     <= nrz_bits;
      wr_precomp <= precomp_codes;
    end
  end

  assign busy = active || coded_valid;
  assign last = coded_valid && coded_last && !stop;

endmodule
