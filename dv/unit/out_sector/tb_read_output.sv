// Read output testbench

module tb_read_output;
  import crz_pkg::*;

  localparam int unsigned SECTORS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed;
  int errors = 0;

  always #1 clk = ~clk;

  crz_cfg_if cfg (.clk(clk));
  crz_col_wr_if #(.W(1)) hd (.clk(clk));
  crz_desc_if desc (.clk(clk));
  crz_axis_if #(.W(AXI_W)) rd (.clk(clk));
  crz_status_if status (.clk(clk));

  crz_read_output dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .hd    (hd),
      .desc  (desc),
      .rd    (rd),
      .status(status)
  );

  // Encoder used only to build stimulus codewords
  logic                 enc_in_valid;
  logic [MOD_IN_W-1:0]  enc_in_word;
  logic                 enc_out_valid;
  logic [MOD_OUT_W-1:0] enc_out_code;

  crz_mod_encoder u_stimulus_encoder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_in_valid),
      .in_word  (enc_in_word),
      .out_valid(enc_out_valid),
      .out_code (enc_out_code)
  );

  // Reference CRC-32, bitwise
  function automatic logic [31:0] crc32_words(input logic [31:0] words[SECTOR_WORDS]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int w = 0; w < SECTOR_WORDS; w++) begin
      for (int b = 0; b < 32; b++) begin
        logic feedback;
        feedback = crc[0] ^ words[w][b];
        crc = crc >> 1;
        if (feedback) crc ^= 32'hEDB8_8320;
      end
    end
    return ~crc;
  endfunction

  typedef struct {
    logic [31:0] data[SECTOR_WORDS];
    logic        has_data;
    logic        slot;
    logic        syndrome_ok;
    logic        bad_crc;
    logic        abort;
    logic        late_reset;
    crz_desc_t   desc;
  } sector_t;

  sector_t sectors[SECTORS];
  logic [LDPC_INFO_COLS-1:0][LDPC_Z-1:0] columns;
  logic [MOD_OUT_W-1:0] codes[MOD_WORDS];

  // Encode a sector into the column image of its codeword
  task automatic build_columns(input sector_t s);
    logic [31:0] crc;
    logic [USER_BITS-1:0] user;
    int produced = 0;
    crc = crc32_words(s.data);
    if (s.bad_crc) crc ^= 32'h0000_0100;
    for (int w = 0; w < SECTOR_WORDS; w++) user[32*w+:32] = s.data[w];
    user[32*SECTOR_WORDS+:32] = crc;
    fork
      begin
        for (int m = 0; m < MOD_WORDS; m++) begin
          @(negedge clk);
          enc_in_valid = 1'b1;
          for (int j = 0; j < MOD_IN_W; j++) enc_in_word[MOD_IN_W-1-j] = user[MOD_IN_W*m+j];
        end
        @(negedge clk);
        enc_in_valid = 1'b0;
      end
      begin
        while (produced < MOD_WORDS) begin
          @(posedge clk);
          if (enc_out_valid) begin
            codes[produced] = enc_out_code;
            produced++;
          end
        end
      end
    join
    columns = '0;
    for (int m = 0; m < MOD_WORDS; m++) begin
      for (int j = 0; j < MOD_OUT_W; j++) begin
        int position = LDPC_SHORTEN + MOD_OUT_W * m + j;
        columns[position/LDPC_Z][position%LDPC_Z] = codes[m][MOD_OUT_W-1-j];
      end
    end
  endtask

  task automatic write_columns(input logic slot);
    for (int c = 0; c < LDPC_INFO_COLS; c++) begin
      @(negedge clk);
      hd.valid = 1'b1;
      hd.slot  = slot;
      hd.col   = LDPC_COL_W'(c);
      hd.data  = columns[c];
    end
    @(negedge clk);
    hd.valid = 1'b0;
  endtask

  task automatic send_desc(input crz_desc_t d);
    @(negedge clk);
    desc.valid = 1'b1;
    desc.desc  = d;
    do @(posedge clk); while (!desc.ready);
    @(negedge clk);
    desc.valid = 1'b0;
  endtask

  // Track output slot ownership as the sector manager would
  logic slot_busy[2];
  int frees_seen = 0;

  always @(posedge clk) begin
    if (rst_n && desc.free_valid) begin
      if (!slot_busy[desc.free_slot]) begin
        $display("ERROR: free of slot %0d that is not in use", desc.free_slot);
        errors++;
      end
      slot_busy[desc.free_slot] = 1'b0;
      frees_seen++;
    end
  end

  // Clock edges of the descriptor, the packet and the status
  localparam int unsigned FULL_RATE_SECTORS = 3;
  localparam longint FIRST_WORD_CLOCKS = 25;
  localparam longint FREE_CLOCKS = 1003;
  localparam longint STATUS_CLOCKS = 2;
  longint desc_clock = -1;
  longint first_clock = -1;
  longint last_clock = -1;
  longint free_clock = -1;
  int     packets_seen = 0;
  int     statuses_seen = 0;
  logic   in_packet = 1'b0;
  logic   status_shown = 1'b0;

  // Count edges at the falling edge, so that no rising-edge process races with the count
  longint edge_count = 0;
  always @(negedge clk) edge_count++;

  // Check the latencies of the sectors read at full rate
  always @(posedge clk) begin
    longint clock;

    clock = edge_count;
    if (rst_n) begin
      if (desc.valid && desc.ready) desc_clock = clock;
      if (desc.free_valid) free_clock = clock;
      if (rd.tvalid && rd.tready && !in_packet) first_clock = clock;
      if (rd.tvalid && rd.tready) in_packet = !rd.tlast;
      if (rd.tvalid && rd.tready && rd.tlast) begin
        last_clock = clock;
        if (packets_seen < FULL_RATE_SECTORS) begin
          $display("tb_read_output: packet %0d: first word %0d clocks after the descriptor, slot free after %0d, %0d words in %0d clocks",
                   packets_seen, first_clock - desc_clock, free_clock - desc_clock, SECTOR_WORDS,
                   clock - first_clock + 1);
          if (first_clock - desc_clock != FIRST_WORD_CLOCKS) begin
            $display("ERROR: packet %0d: first word %0d clocks after the descriptor, expected %0d",
                     packets_seen, first_clock - desc_clock, FIRST_WORD_CLOCKS);
            errors++;
          end
          if (free_clock - desc_clock != FREE_CLOCKS) begin
            $display("ERROR: packet %0d: slot returned %0d clocks after the descriptor, expected %0d",
                     packets_seen, free_clock - desc_clock, FREE_CLOCKS);
            errors++;
          end
          if (clock - first_clock + 1 != SECTOR_WORDS) begin
            $display("ERROR: packet %0d: %0d clocks for %0d words with tready high", packets_seen,
                     clock - first_clock + 1, SECTOR_WORDS);
            errors++;
          end
        end
        packets_seen++;
      end

      // Require each packet's status in the clock after its last word
      if (status.valid && !status_shown && statuses_seen < SECTORS &&
          sectors[statuses_seen].has_data && !sectors[statuses_seen].abort) begin
        $display("tb_read_output: status %0d offered %0d clocks after the last word", statuses_seen,
                 clock - last_clock);
        if (clock - last_clock != STATUS_CLOCKS) begin
          $display("ERROR: status %0d offered %0d clocks after the last word, expected %0d",
                   statuses_seen, clock - last_clock, STATUS_CLOCKS);
          errors++;
        end
      end
      status_shown = status.valid && !status.ready;
      if (status.valid && status.ready) statuses_seen++;
    end
  end

  // Read data at full rate for the first sectors, then random backpressure
  int ready_percent = 70;
  always @(negedge clk) begin
    rd.tready     = (packets_seen < FULL_RATE_SECTORS) || ($urandom_range(99) < ready_percent);
    status.ready  = ($urandom_range(99) < 80);
  end

  // Check read data and statuses against the sectors sent
  int data_sector = 0;
  int word_index = 0;
  int status_index = 0;
  int abort_at_word = -1;
  logic pad_started = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rd.tvalid && rd.tready) begin
      while (data_sector < SECTORS && !sectors[data_sector].has_data) data_sector++;
      if (data_sector >= SECTORS) begin
        $display("ERROR: read data beyond the last sector");
        errors++;
      end else begin
        sector_t s;
        logic [31:0] expected;
        s = sectors[data_sector];
        expected = s.data[word_index];
        if (s.abort && abort_at_word >= 0 && word_index >= abort_at_word) begin
          // After the reset, words still in flight are real, then zero padding follows
          if (!pad_started && rd.tdata !== expected) pad_started = 1'b1;
          if (pad_started) expected = '0;
          if (!pad_started && word_index >= abort_at_word + 40) begin
            $display("ERROR: sector %0d word %0d: data still flowing after the reset", data_sector,
                     word_index);
            errors++;
          end
        end
        if (rd.tdata !== expected) begin
          $display("ERROR: sector %0d word %0d: expected %08x got %08x", data_sector, word_index,
                   expected, rd.tdata);
          errors++;
        end
        if (rd.tlast !== (word_index == SECTOR_WORDS - 1)) begin
          $display("ERROR: sector %0d word %0d: TLAST %0b", data_sector, word_index, rd.tlast);
          errors++;
        end
        word_index++;
        if (word_index == SECTOR_WORDS) begin
          word_index = 0;
          data_sector++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && status.valid && status.ready) begin
      sector_t s;
      crz_result_e expected;
      s = sectors[status_index];
      if (!s.has_data) expected = s.desc.result;
      else if (s.abort) expected = RESULT_ABORTED;
      else if (s.syndrome_ok && !s.bad_crc) expected = RESULT_GOOD;
      else expected = RESULT_UNCORRECTABLE;
      if (status.status.result !== expected || status.status.seq !== s.desc.seq ||
          status.status.zone !== s.desc.zone || status.status.write !== 1'b0 ||
          status.status.corrected_bits !== s.desc.corrected_bits ||
          status.status.local_iters !== s.desc.local_iters) begin
        $display("ERROR: status %0d: expected result %0d seq %0d, got result %0d seq %0d",
                 status_index, expected, s.desc.seq, status.status.result, status.status.seq);
        errors++;
      end
      if (s.has_data && !s.abort && (data_sector <= status_index)) begin
        $display("ERROR: status %0d arrived before its data", status_index);
        errors++;
      end
      status_index++;
    end
  end

  // Packets that the sectors before this one send
  function automatic int packet_count(input int sector);
    int count = 0;
    for (int i = 0; i < sector; i++) count += int'(sectors[i].has_data);
    return count;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_read_output: seed %0d, %0d sectors", seed, SECTORS);

    cfg.chan_rst = 1'b0;
    cfg.glb      = '0;
    cfg.bank[0]  = '0;
    cfg.bank[1]  = '0;
    hd.valid     = 1'b0;
    hd.slot      = 1'b0;
    hd.col       = '0;
    hd.data      = '0;
    desc.valid   = 1'b0;
    desc.desc    = '0;
    enc_in_valid = 1'b0;
    enc_in_word  = '0;
    slot_busy[0] = 1'b0;
    slot_busy[1] = 1'b0;

    // Plan the sectors: data and no-data, good and bad, one soft reset
    for (int i = 0; i < SECTORS; i++) begin
      sectors[i].has_data    = (i % 4 != 3);
      sectors[i].syndrome_ok = (i % 5 != 2);
      sectors[i].bad_crc     = (i == 4);
      sectors[i].late_reset  = (i == 1);
      sectors[i].abort       = (i == 8) || sectors[i].late_reset;
      sectors[i].slot        = 1'(i);
      for (int w = 0; w < SECTOR_WORDS; w++) sectors[i].data[w] = $urandom;
      sectors[i].desc = '0;
      sectors[i].desc.seq = SEQ_W'(100 + i);
      sectors[i].desc.zone = ZONE_W'(i);
      sectors[i].desc.has_data = sectors[i].has_data;
      sectors[i].desc.out_slot = sectors[i].slot;
      sectors[i].desc.result = sectors[i].has_data ? RESULT_GOOD :
                               ((i % 8 == 3) ? RESULT_SYNC_MISSED : RESULT_OVERRUN);
      sectors[i].desc.syndrome_ok = sectors[i].syndrome_ok;
      sectors[i].desc.corrected_bits = 16'($urandom_range(500));
      sectors[i].desc.local_iters = 6'($urandom_range(9));
      sectors[i].desc.global_iters = 2'd1;
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Feed the sectors in order, building each slot while the other drains
    for (int i = 0; i < SECTORS; i++) begin
      $display("tb_read_output: sector %0d has_data %0b", i, sectors[i].has_data);
      if (sectors[i].has_data) begin
        while (slot_busy[sectors[i].slot]) @(posedge clk);
        build_columns(sectors[i]);
        write_columns(sectors[i].slot);
        slot_busy[sectors[i].slot] = 1'b1;
      end
      send_desc(sectors[i].desc);
      if (sectors[i].late_reset) begin
        // Reset the channel in the clock in which the decoders drain after the last word
        wait (packets_seen == packet_count(i) + 1);
        @(negedge clk);
        cfg.chan_rst = 1'b1;
        repeat (CHAN_RESET_CLOCKS) @(negedge clk);
        cfg.chan_rst = 1'b0;
        slot_busy[sectors[i].slot] = 1'b0;
      end else if (sectors[i].abort) begin
        // Reset the channel while the packet is on its way
        wait (data_sector == i && word_index >= 300);
        abort_at_word = word_index;
        @(negedge clk);
        cfg.chan_rst = 1'b1;
        repeat (CHAN_RESET_CLOCKS) @(negedge clk);
        cfg.chan_rst = 1'b0;
        slot_busy[sectors[i].slot] = 1'b0;
      end
    end

    fork
      wait (status_index == SECTORS);
      begin
        repeat (200000) @(posedge clk);
        $display("ERROR: time-out with %0d of %0d statuses", status_index, SECTORS);
        errors++;
      end
    join_any
    repeat (20) @(posedge clk);

    if (rd.tvalid || status.valid) begin
      $display("ERROR: output still pending at the end");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
