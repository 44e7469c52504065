// Read output: output buffer, modulation decoding, CRC check, read data and status

module crz_read_output
  import crz_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          crz_cfg_if.unit   cfg,
          crz_col_wr_if.dst hd,
          crz_desc_if.out   desc,
          crz_axis_if.src   rd,
          crz_status_if.src status
);

  localparam int unsigned PAIR_W = 2 * MOD_OUT_W;
  localparam int unsigned PAIRS = MOD_WORDS / 2;
  localparam int unsigned PAIR_IDX_W = $clog2(PAIRS + 1);
  localparam int unsigned COL_ADDR_W = $clog2(LDPC_INFO_COLS);
  // A credit takes 20 clocks to come back through the extraction stage, the decoders and the
  // FIFO, so the FIFO must hold at least 20 words to sustain one word per clock.
  localparam int unsigned FIFO_DEPTH = 24;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned COLQ_DEPTH = 3;
  localparam int unsigned WORD_IDX_W = $clog2(SECTOR_WORDS + 2);
  localparam int unsigned FIRST_OFFSET = LDPC_SHORTEN;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PRIME,
    ST_RUN,
    ST_DRAIN,
    ST_PAD,
    ST_FLUSH,
    ST_STATUS
  } state_e;

  state_e                                       state;
  crz_desc_t                                    sector;
  logic                                         aborted;
  logic                                         sector_freed;

  // Output buffer, one macro per slot
  logic      [OUTPUT_SLOTS-1:0]                 buf_en;
  logic      [OUTPUT_SLOTS-1:0]                 buf_we;
  logic      [OUTPUT_SLOTS-1:0][COL_ADDR_W-1:0] buf_addr;
  logic      [OUTPUT_SLOTS-1:0][    LDPC_Z-1:0] buf_rdata;
  logic                                         col_read;
  logic      [    COL_ADDR_W:0]                 col_next;
  logic                                         col_pending;

  for (genvar s = 0; s < OUTPUT_SLOTS; s++) begin : g_slot
    logic write_here;
    logic read_here;

    assign write_here  = hd.valid && (hd.slot == 1'(s)) && !cfg.chan_rst;
    assign read_here   = col_read && (sector.out_slot == 1'(s));
    assign buf_we[s]   = write_here;
    assign buf_en[s]   = write_here || read_here;
    assign buf_addr[s] = write_here ? COL_ADDR_W'(hd.col) : col_next[COL_ADDR_W-1:0];

    crz_ram_sp #(
        .WORDS(LDPC_INFO_COLS),
        .WIDTH(LDPC_Z)
    ) u_buffer (
        .clk  (clk),
        .en   (buf_en[s]),
        .we   (buf_we[s]),
        .addr (buf_addr[s]),
        .wdata(hd.data),
        .rdata(buf_rdata[s])
    );
  end

  // Column queue between the buffer and the extraction window
  logic [COLQ_DEPTH-1:0][LDPC_Z-1:0] colq;
  logic [           1:0]             colq_count;
  logic                              colq_push;
  logic                              colq_pop;
  logic [    LDPC_Z-1:0]             colq_in;
  logic [  2*LDPC_Z-1:0]             window;
  logic [           7:0]             offset;
  logic [PAIR_IDX_W-1:0]             pair_index;
  logic                              cols_done;
  logic                              step;
  logic                              step_shift;
  logic [  CREDIT_W-1:0]             credits;
  logic                              fifo_pop;

  assign colq_in   = buf_rdata[sector.out_slot];
  assign colq_push = col_pending;
  assign cols_done = (col_next == (COL_ADDR_W + 1)'(LDPC_INFO_COLS)) && !col_pending;

  // Read columns ahead while the queue has room
  always_comb begin
    col_read = 1'b0;
    if ((state == ST_PRIME || state == ST_RUN) && !aborted &&
        col_next < (COL_ADDR_W + 1)'(LDPC_INFO_COLS)) begin
      col_read = (2'(colq_count) + 2'(col_pending) - 2'(colq_pop)) < 2'(COLQ_DEPTH - 1);
    end
  end

  // Issue one codeword pair per clock while credits remain
  assign step_shift = (9'(offset) + 9'(PAIR_W)) >= 9'(LDPC_Z);
  always_comb begin
    step = 1'b0;
    if (state == ST_RUN && !aborted && pair_index < PAIR_IDX_W'(PAIRS) && credits != 0) begin
      step = !step_shift || colq_count != 0 || cols_done;
    end
  end

  assign colq_pop = (state == ST_PRIME && colq_count == 2'd2) || (step && step_shift && colq_count != 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      colq_count <= '0;
    end else if (state == ST_IDLE) begin
      colq_count <= '0;
    end else begin
      colq_count <= colq_count + 2'(colq_push) - (colq_pop ? ((state == ST_PRIME) ? 2'd2 : 2'd1) : 2'd0);
    end
  end

  always_ff @(posedge clk) begin
    if (colq_pop && state == ST_PRIME) begin
      colq[0] <= colq_push ? colq_in : colq[2];
      colq[1] <= colq[2];
    end else if (colq_pop) begin
      colq[0] <= colq[1];
      colq[1] <= colq[2];
      if (colq_push) begin
        colq[colq_count-1'b1] <= colq_in;
      end
    end else if (colq_push) begin
      colq[colq_count] <= colq_in;
    end
  end

  // Keep a two-column window and advance it by one pair per step
  always_ff @(posedge clk) begin
    if (state == ST_PRIME && colq_count == 2'd2) begin
      window <= {colq[1], colq[0]};
    end else if (step && step_shift) begin
      window <= {colq[0], window[2*LDPC_Z-1:LDPC_Z]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset      <= '0;
      pair_index  <= '0;
      col_next    <= '0;
      col_pending <= 1'b0;
    end else begin
      col_pending <= col_read;
      if (col_read) begin
        col_next <= col_next + 1'b1;
      end
      if (step) begin
        offset     <= offset + 8'(PAIR_W);
        pair_index <= pair_index + 1'b1;
      end
      if (state == ST_IDLE) begin
        offset     <= 8'(FIRST_OFFSET);
        pair_index <= '0;
        col_next   <= '0;
      end
    end
  end

  // Extract the pair and split it into two codewords, first recorded bit as bit 16
  logic                 extract_valid;
  logic [   PAIR_W-1:0] extract_bits;
  logic [MOD_OUT_W-1:0] code_first;
  logic [MOD_OUT_W-1:0] code_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      extract_valid <= 1'b0;
    end else begin
      extract_valid <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      extract_bits <= window[9'(offset)+:PAIR_W];
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < MOD_OUT_W; bit_index++) begin
      code_first[MOD_OUT_W-1-bit_index]  = extract_bits[bit_index];
      code_second[MOD_OUT_W-1-bit_index] = extract_bits[MOD_OUT_W+bit_index];
    end
  end

  // Decode both codewords
  logic                decoded_valid;
  // The two decoders run in lockstep, so only the first one's valid is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic                decoded_valid_second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MOD_IN_W-1:0] word_first;
  logic [MOD_IN_W-1:0] word_second;
  logic [   AXI_W-1:0] user_word;

  crz_mod_decoder u_decode_first (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (extract_valid),
      .in_code  (code_first),
      .out_valid(decoded_valid),
      .out_word (word_first)
  );

  crz_mod_decoder u_decode_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (extract_valid),
      .in_code  (code_second),
      .out_valid(decoded_valid_second),
      .out_word (word_second)
  );

  // Pack two 16-bit words, first recorded bit at bit 0 of the user word
  always_comb begin
    for (int bit_index = 0; bit_index < MOD_IN_W; bit_index++) begin
      user_word[bit_index]          = word_first[MOD_IN_W-1-bit_index];
      user_word[MOD_IN_W+bit_index] = word_second[MOD_IN_W-1-bit_index];
    end
  end

  // Count decoded words; the word after the data carries the CRC
  logic [WORD_IDX_W-1:0] decoded_count;
  logic [WORD_IDX_W-1:0] pushed_count;
  logic                  decoded_is_crc;
  logic [     AXI_W-1:0] received_crc;
  logic [     AXI_W-1:0] computed_crc;
  logic                  crc_feed;
  logic                  fifo_push;
  logic [       AXI_W:0] fifo_in;
  logic [       AXI_W:0] fifo_head;
  logic                  fifo_empty;
  logic                  fifo_full;
  // The credits already bound the FIFO, so its count is left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  CREDIT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  pad_push;
  logic                  last_word;

  assign decoded_is_crc = decoded_valid && (decoded_count == WORD_IDX_W'(SECTOR_WORDS));
  assign crc_feed = decoded_valid && !decoded_is_crc;
  assign pad_push = (state == ST_PAD) && !fifo_full && pushed_count < WORD_IDX_W'(SECTOR_WORDS);
  assign fifo_push = crc_feed || pad_push;
  assign last_word = pushed_count == WORD_IDX_W'(SECTOR_WORDS - 1);
  assign fifo_in = {last_word, pad_push ? '0 : user_word};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_count <= '0;
      pushed_count  <= '0;
    end else if (state == ST_IDLE) begin
      decoded_count <= '0;
      pushed_count  <= '0;
    end else begin
      if (decoded_valid) decoded_count <= decoded_count + 1'b1;
      if (fifo_push) pushed_count <= pushed_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (decoded_is_crc) begin
      received_crc <= user_word;
    end
  end

  crz_crc32 u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(state == ST_IDLE),
      .valid(crc_feed),
      .data (user_word),
      .crc  (computed_crc)
  );

  crz_fifo #(
      .WIDTH(AXI_W + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (fifo_push),
      .push_data(fifo_in),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign rd.tvalid = !fifo_empty;
  assign rd.tdata  = fifo_head[AXI_W-1:0];
  assign rd.tlast  = fifo_head[AXI_W];
  assign fifo_pop  = rd.tvalid && rd.tready;

  // Reserve FIFO room for every pair in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(FIFO_DEPTH);
    end else if (state == ST_IDLE) begin
      credits <= CREDIT_W'(FIFO_DEPTH);
    end else begin
      credits <= credits - CREDIT_W'(step) + CREDIT_W'(fifo_pop);
    end
  end

  // Judge the sector
  logic        crc_ok;
  crz_result_e verdict;

  crz_status_t status_word;

  assign crc_ok = (computed_crc == received_crc);

  always_comb begin
    status_word                = '0;
    status_word.corrected_bits = sector.corrected_bits;
    status_word.erased_bits    = sector.erased_bits;
    status_word.local_iters    = sector.local_iters;
    status_word.global_iters   = sector.global_iters;
    status_word.retained       = sector.retained;
    status_word.result         = verdict;
    status_word.write          = 1'b0;
    status_word.zone           = sector.zone;
    status_word.seq            = sector.seq;
  end

  crz_status_judge u_judge (
      .has_data   (sector.has_data),
      .aborted    (aborted),
      .syndrome_ok(sector.syndrome_ok),
      .crc_ok     (crc_ok),
      .reported   (sector.result),
      .result     (verdict)
  );

  // Sequence one sector at a time, in descriptor order
  assign desc.ready = (state == ST_IDLE) && !status.valid && !cfg.chan_rst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      sector          <= '0;
      aborted         <= 1'b0;
      sector_freed    <= 1'b0;
      desc.free_valid <= 1'b0;
      desc.free_slot  <= 1'b0;
      status.valid    <= 1'b0;
      status.status   <= '0;
    end else begin
      desc.free_valid <= 1'b0;

      if (cfg.chan_rst && (state == ST_PRIME || state == ST_RUN || state == ST_DRAIN)) begin
        aborted <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          aborted <= 1'b0;
          if (desc.valid && desc.ready) begin
            sector <= desc.desc;
            state  <= desc.desc.has_data ? ST_PRIME : ST_STATUS;
          end
        end

        ST_PRIME: begin
          if (aborted) begin
            state <= ST_DRAIN;
          end else if (colq_count == 2'd2) begin
            state <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (aborted || pair_index == PAIR_IDX_W'(PAIRS)) begin
            state <= ST_DRAIN;
          end
        end

        // Wait for pairs still in the decoders
        ST_DRAIN: begin
          if (!extract_valid && decoded_count == WORD_IDX_W'(pair_index) && !step) begin
            if (aborted) begin
              state <= (pushed_count == 0) ? ST_FLUSH : ST_PAD;
            end else if (fifo_empty && !cfg.chan_rst) begin
              // Send the status without passing through ST_FLUSH. The CRC and the received CRC
              // are already registered, and without backpressure the last word has just left.
              // A reset in this clock sets aborted, so that case still goes through ST_FLUSH.
              state         <= ST_STATUS;
              status.valid  <= 1'b1;
              status.status <= status_word;
            end else begin
              state <= ST_FLUSH;
            end
          end
        end

        // Pad an interrupted packet to its last word
        ST_PAD: begin
          if (pushed_count == WORD_IDX_W'(SECTOR_WORDS)) begin
            state <= ST_FLUSH;
          end
        end

        ST_FLUSH: begin
          if (fifo_empty) begin
            state         <= ST_STATUS;
            status.valid  <= 1'b1;
            status.status <= status_word;
          end
        end

        ST_STATUS: begin
          if (!status.valid) begin
            status.valid  <= 1'b1;
            status.status <= status_word;
          end else if (status.ready) begin
            status.valid <= 1'b0;
            state        <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase

      // Release the slot once every column has been read
      if (state == ST_IDLE) begin
        sector_freed <= 1'b0;
      end else if (cfg.chan_rst) begin
        sector_freed <= 1'b1;
      end else if ((state == ST_RUN || state == ST_DRAIN) && cols_done && !aborted && !sector_freed) begin
        desc.free_valid <= 1'b1;
        desc.free_slot  <= sector.out_slot;
        sector_freed    <= 1'b1;
      end
    end
  end

endmodule
