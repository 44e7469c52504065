// Write path testbench

module tb_write_path;
  import crz_pkg::*;
  import crz_ldpc_code_pkg::LDPC_SHIFT;
  import crz_tb_dpi_pkg::crz_model_write_sector;

`ifndef TB_LANES
  localparam int unsigned LANES = 8;
`else
  localparam int unsigned LANES = `TB_LANES;
`endif
  localparam int unsigned CHUNKS = (SECTOR_BITS + LANES - 1) / LANES;
  localparam int unsigned START_LATENCY = 3;
  localparam int unsigned GATE_CLOCKS = CHUNKS + START_LATENCY + 2;
  localparam int unsigned DATA_END = DATA_OFFSET + DATA_BITS;

  typedef byte unsigned bits_t[];
  typedef int unsigned words_t[];

  logic clk;
  logic rst_n;

  crz_cfg_if cfg (.clk(clk));
  crz_gate_if gate (.clk(clk));
  crz_axis_if #(.W(AXI_W)) wr (.clk(clk));
  crz_status_if status (.clk(clk));

  logic [LANES-1:0]                wr_nrz;
  logic [LANES-1:0][PRECOMP_W-1:0] wr_precomp;
  logic                            wr_enable;
  logic                            release_bank_valid;
  logic                            release_bank;
  logic                            status_lost;

  crz_write_path #(
      .LANES(LANES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (gate),
      .wr                (wr),
      .wr_nrz            (wr_nrz),
      .wr_precomp        (wr_precomp),
      .wr_enable         (wr_enable),
      .status            (status),
      .release_bank_valid(release_bank_valid),
      .release_bank      (release_bank),
      .status_lost       (status_lost)
  );

  crz_write_field_monitor #(
      .LANES(LANES)
  ) u_field_monitor (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_nrz   (wr_nrz),
      .wr_enable(wr_enable)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int errors = 0;
  int seed;
  string scenario;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, message);
  endtask

  // Reference sector

  int unsigned mod_table[65536];

  function automatic bit mod_word_ok(int unsigned code);
    int run1 = 0, run0 = 0, best1 = 0, lead1 = -1, lead0 = -1;
    bit even_any = 0, odd_any = 0;
    for (int i = 0; i < 17; i++) begin
      bit b = code[16-i];
      if (b) begin
        run1++;
        run0 = 0;
        if (i % 2 == 0) even_any = 1;
        else odd_any = 1;
        if (lead0 < 0) lead0 = i;
      end else begin
        run0++;
        run1 = 0;
        if (lead1 < 0) lead1 = i;
      end
      if (run1 > best1) best1 = run1;
    end
    if (lead1 < 0) lead1 = 17;
    if (lead0 < 0) lead0 = 17;
    return best1 <= 4 && lead1 <= 2 && run1 <= 2 && lead0 <= 7 && run0 <= 7 && even_any && odd_any;
  endfunction

  function automatic void build_mod_table();
    int n = 0;
    for (int c = 0; c < 131072 && n < 65536; c++) begin
      if (mod_word_ok(c)) begin
        mod_table[n] = c;
        n++;
      end
    end
  endfunction

  function automatic int unsigned crc32_bytes(words_t words);
    int unsigned crc = 32'hFFFF_FFFF;
    for (int w = 0; w < words.size(); w++) begin
      for (int b = 0; b < 4; b++) begin
        crc ^= (words[w] >> (8 * b)) & 8'hFF;
        for (int j = 0; j < 8; j++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // Build the code bits of a whole sector from its user words
  function automatic bits_t sector_code_bits(words_t words);
    bits_t u = new[USER_BITS];
    bits_t v = new[CODED_BITS];
    bits_t cw = new[LDPC_N];
    bits_t syn[LDPC_ROWS];
    bits_t par[LDPC_ROWS];
    bits_t c = new[SECTOR_BITS];
    int unsigned crc;
    int k;
    int x_shift;

    crc = crc32_bytes(words);
    for (int w = 0; w < SECTOR_WORDS; w++) for (int i = 0; i < 32; i++) u[32*w+i] = words[w][i];
    for (int i = 0; i < 32; i++) u[32*SECTOR_WORDS+i] = crc[i];

    for (int m = 0; m < MOD_WORDS; m++) begin
      int unsigned word = 0;
      int unsigned code;
      for (int i = 0; i < 16; i++) word = (word << 1) | u[16*m+i];
      code = mod_table[word];
      for (int i = 0; i < 17; i++) v[17*m+i] = code[16-i];
    end

    for (int j = 0; j < LDPC_N; j++) cw[j] = 0;
    for (int i = 0; i < CODED_BITS; i++) cw[LDPC_SHORTEN+i] = v[i];

    // Information syndrome straight from the base matrix
    for (int r = 0; r < LDPC_ROWS; r++) begin
      syn[r] = new[LDPC_Z];
      for (int i = 0; i < LDPC_Z; i++) syn[r][i] = 0;
      for (int col = 0; col < LDPC_INFO_COLS; col++) begin
        int s = LDPC_SHIFT[r][col];
        if (s >= 0) for (int i = 0; i < LDPC_Z; i++) syn[r][i] ^= cw[col*LDPC_Z+(i+s)%LDPC_Z];
      end
    end
    x_shift = LDPC_SHIFT[0][LDPC_INFO_COLS];
    for (int j = 0; j < LDPC_ROWS; j++) par[j] = new[LDPC_Z];
    for (int i = 0; i < LDPC_Z; i++) begin
      par[0][i] = 0;
      for (int r = 0; r < LDPC_ROWS; r++) par[0][i] ^= syn[r][i];
    end
    for (int i = 0; i < LDPC_Z; i++) par[1][i] = syn[0][i] ^ par[0][(i+x_shift)%LDPC_Z];
    for (int j = 1; j < LDPC_ROWS - 1; j++) begin
      for (int i = 0; i < LDPC_Z; i++)
      par[j+1][i] = syn[j][i] ^ par[j][i] ^ (j == 7 ? par[0][i] : 0);
    end
    for (int j = 0; j < LDPC_ROWS; j++)
    for (int i = 0; i < LDPC_Z; i++) cw[LDPC_K+j*LDPC_Z+i] = par[j][i];

    // Check every parity check of the whole codeword
    for (int r = 0; r < LDPC_ROWS; r++) begin
      for (int i = 0; i < LDPC_Z; i++) begin
        byte unsigned check = 0;
        for (int col = 0; col < LDPC_COLS; col++) begin
          int s = LDPC_SHIFT[r][col];
          if (s >= 0) check ^= cw[col*LDPC_Z+(i+s)%LDPC_Z];
        end
        if (check != 0) begin
          $display("reference encoder: check %0d not satisfied", r * LDPC_Z + i);
          $fatal(1, "reference LDPC encoder is wrong");
        end
      end
    end

    // Lay out the sector
    k = 0;
    for (int i = 0; i < PREAMBLE_BITS; i++) c[k++] = i % 2;
    for (int i = 0; i < SYNC_BITS; i++) c[k++] = SYNC_MARK_A[SYNC_BITS-1-i];
    for (int i = 0; i < GAP_BITS; i++) c[k++] = i % 2;
    for (int i = 0; i < SYNC_BITS; i++) c[k++] = SYNC_MARK_B[SYNC_BITS-1-i];
    for (int m = 0; m < MOD_WORDS; m++) begin
      for (int i = 0; i < 17; i++) c[k++] = v[17*m+i];
      if (m < BLOCKS * BLOCK_CODEWORDS && m % BLOCK_CODEWORDS != BLOCK_CODEWORDS - 1) begin
        int g = (m / BLOCK_CODEWORDS) * (BLOCK_CODEWORDS - 1) + m % BLOCK_CODEWORDS;
        c[k++] = cw[LDPC_K+2*g];
        c[k++] = cw[LDPC_K+2*g+1];
      end
    end
    for (int i = 0; i < POSTAMBLE_BITS; i++) c[k++] = i % 2;
    if (k != SECTOR_BITS) $fatal(1, "reference layout has %0d bits", k);
    return c;
  endfunction

  // Packets

  typedef struct {
    words_t words;
    int     length;
  } packet_t;

  packet_t send_queue[$];
  int packets_sent = 0;
  int words_sent = 0;
  int gap_percent = 30;
  bit in_packet = 0;

  function automatic words_t random_words();
    words_t words = new[SECTOR_WORDS];
    for (int i = 0; i < SECTOR_WORDS; i++) words[i] = $urandom;
    return words;
  endfunction

  // Drive AXI words with random gaps; hold data until accepted
  initial begin
    wr.tvalid = 1'b0;
    wr.tdata  = '0;
    wr.tlast  = 1'b0;
    forever begin
      @(posedge clk);
      if (send_queue.size() != 0) begin
        packet_t p;
        bit aborted;
        aborted = 0;
        p = send_queue[0];
        in_packet = 1;
        for (int i = 0; i < p.length && !aborted; i++) begin
          while ($urandom_range(
              99
          ) < gap_percent) begin
            wr.tvalid <= 1'b0;
            @(posedge clk);
          end
          wr.tvalid <= 1'b1;
          wr.tdata  <= p.words[i%SECTOR_WORDS];
          wr.tlast  <= i == p.length - 1;
          @(posedge clk);
          // A hard reset ends the packet on the controller side too
          while (!(wr.tready && rst_n)) begin
            if (!rst_n && i != 0) begin
              aborted = 1;
              break;
            end
            @(posedge clk);
          end
          if (!aborted) words_sent++;
        end
        wr.tvalid <= 1'b0;
        wr.tlast  <= 1'b0;
        if (send_queue.size() != 0) void'(send_queue.pop_front());
        if (!aborted) packets_sent++;
        in_packet = 0;
      end
    end
  end

  // Write port capture

  typedef struct {
    bits_t nrz;
    bits_t precomp;
    int    clocks;
  } capture_t;

  capture_t captures[$];
  bits_t cap_nrz[$];
  int cap_clocks = 0;
  bits_t cap_bits;
  bits_t cap_codes;
  int cap_count = 0;
  bit capturing = 0;
  int enable_rise_time = -1;
  int start_time = -1;

  always @(posedge clk) begin
    if (gate.start) start_time = $time;
    if (rst_n && wr_enable) begin
      if (!capturing) begin
        capturing = 1;
        cap_bits = new[CHUNKS * LANES];
        cap_codes = new[CHUNKS * LANES];
        cap_count = 0;
        enable_rise_time = $time;
        if (start_time < 0 || (enable_rise_time - start_time) != 2 * START_LATENCY)
          fail($sformatf(
               "wr_enable rose %0d clocks after gate start", (enable_rise_time - start_time) / 2));
      end
      if (cap_count < CHUNKS * LANES) begin
        for (int i = 0; i < LANES; i++) begin
          cap_bits[cap_count+i]  = wr_nrz[i];
          cap_codes[cap_count+i] = wr_precomp[i];
        end
      end
      cap_count += LANES;
    end else if (rst_n) begin
      if (!capturing && (wr_nrz != '0 || wr_precomp != '0))
        fail("write bits while wr_enable is low");
      if (capturing) begin
        capture_t cap;
        capturing = 0;
        cap.nrz = cap_bits;
        cap.precomp = cap_codes;
        cap.clocks = cap_count / LANES;
        captures.push_back(cap);
      end
    end
  end

  // Expected results

  typedef struct {
    int          seq;
    int          zone;
    crz_result_e result;
  } expect_status_t;

  expect_status_t expect_status[$];
  int statuses_seen = 0;
  logic [7:0][PRECOMP_W-1:0] precomp_bank[2];
  bit precomp_on;

  always @(posedge clk) begin
    if (rst_n && status.valid && status.ready) begin
      statuses_seen++;
      if (expect_status.size() == 0) begin
        fail($sformatf(
             "unexpected status seq %0d result %s", status.status.seq, status.status.result.name()
             ));
      end else begin
        expect_status_t e;
        e = expect_status.pop_front();
        if (status.status.seq != SEQ_W'(e.seq) || status.status.zone != ZONE_W'(e.zone) ||
            status.status.result != e.result || !status.status.write)
          fail($sformatf(
               "status seq %0d zone %0d result %s write %0d, expected seq %0d zone %0d %s",
               status.status.seq,
               status.status.zone,
               status.status.result.name(),
               status.status.write,
               e.seq,
               e.zone,
               e.result.name()
               ));
        else $display("  status seq %0d %s", e.seq, e.result.name());
      end
    end
  end

  bit hold_status = 1'b0;
  int lost_count = 0;

  always @(posedge clk) status.ready <= !hold_status && ($urandom_range(99) < 70);

  always @(posedge clk) if (rst_n && status_lost) lost_count++;

  // Compare a capture with the reference, whole or up to an early stop
  task automatic check_capture(words_t words, int bank, int expect_clocks, string what);
    bits_t c;
    capture_t cap;
    byte unsigned x = 0;
    int mismatches = 0;
    int hist = 0;
    if (captures.size() == 0) begin
      fail($sformatf("%s: nothing written", what));
      return;
    end
    cap = captures.pop_front();
    if (cap.clocks != expect_clocks)
      fail($sformatf("%s: wr_enable high %0d clocks, expected %0d", what, cap.clocks, expect_clocks
           ));
    c = sector_code_bits(words);
    for (int k = 0; k < cap.clocks * LANES && k < CHUNKS * LANES; k++) begin
      byte unsigned exp_x = 0;
      byte unsigned exp_p = 0;
      if (k < SECTOR_BITS) begin
        x = c[k] ^ x;
        exp_x = x;
        if (c[k] && precomp_on) exp_p = precomp_bank[bank][hist];
        hist = ((hist << 1) | c[k]) & 7;
      end
      if (cap.nrz[k] != exp_x || cap.precomp[k] != exp_p) begin
        if (mismatches < 5)
          $display(
              "  %s bit %0d: nrz %0d precomp %0d, expected %0d %0d",
              what,
              k,
              cap.nrz[k],
              cap.precomp[k],
              exp_x,
              exp_p
          );
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%s: %0d write bits differ", what, mismatches));
    else $display("  %s: %0d clocks written match the reference", what, cap.clocks);
    check_model(words, bank, cap, what);
  endtask

  // Compare a capture with the project's C model of the write path
  task automatic check_model(words_t words, int bank, capture_t cap, string what);
    int unsigned  model_words    [ 1024];
    byte unsigned model_table    [    8];
    byte unsigned model_nrz      [39098];
    byte unsigned model_precomp  [39098];
    int           mismatches = 0;
    for (int i = 0; i < SECTOR_WORDS; i++) model_words[i] = words[i];
    for (int i = 0; i < 8; i++) model_table[i] = 8'(precomp_bank[bank][i]);
    crz_model_write_sector(model_words, model_table, precomp_on, model_nrz, model_precomp);
    for (int k = 0; k < cap.clocks * LANES && k < SECTOR_BITS; k++) begin
      if (cap.nrz[k] != model_nrz[k] || cap.precomp[k] != model_precomp[k]) begin
        if (mismatches < 5)
          $display(
              "  %s bit %0d: nrz %0d precomp %0d, C model %0d %0d",
              what,
              k,
              cap.nrz[k],
              cap.precomp[k],
              model_nrz[k],
              model_precomp[k]
          );
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%s: %0d bits differ from the C model", what, mismatches));
    else $display("  %s: matches the C model", what);
  endtask

  // Gates

  int gate_seq = 0;

  task automatic run_gate(int clocks, int bank, int zone, bit ignore = 0,
                          crz_result_e ignore_result = RESULT_GATE_OVERLAP);
    gate.tag.bank <= 1'(bank);
    gate.tag.zone <= ZONE_W'(zone);
    gate.tag.retry <= RETRY_NORMAL;
    gate.seq <= SEQ_W'(gate_seq);
    if (ignore) begin
      gate.ignore <= 1'b1;
      gate.ignore_result <= ignore_result;
      gate.tag.start <= 1'b1;
      @(posedge clk);
      gate.ignore <= 1'b0;
      gate.tag.start <= 1'b0;
    end else begin
      gate.gate <= 1'b1;
      gate.start <= 1'b1;
      gate.tag.start <= 1'b1;
      @(posedge clk);
      gate.start <= 1'b0;
      gate.tag.start <= 1'b0;
      repeat (clocks - 1) @(posedge clk);
      gate.gate <= 1'b0;
    end
    gate_seq++;
    repeat (GATE_GAP_MIN) @(posedge clk);
  endtask

  task automatic expect_result(int zone, crz_result_e result);
    expect_status_t e;
    e.seq = gate_seq;
    e.zone = zone;
    e.result = result;
    expect_status.push_back(e);
  endtask

  task automatic wait_sent(int count);
    $display("  waiting for %0d packets, %0d sent", count, packets_sent);
    while (packets_sent < count) @(posedge clk);
  endtask

  task automatic wait_words(int count);
    while (words_sent < count) @(posedge clk);
  endtask

  task automatic queue_packet(words_t words, int length = SECTOR_WORDS);
    packet_t p;
    p.words  = words;
    p.length = length;
    send_queue.push_back(p);
  endtask

  // Scenarios

  task automatic scenario_random(int sectors);
    words_t data[$];
    int banks[$];
    for (int s = 0; s < sectors; s++) begin
      data.push_back(random_words());
      queue_packet(data[s]);
    end
    wait_sent(1);
    repeat (200) @(posedge clk);
    for (int s = 0; s < sectors; s++) begin
      int bank = $urandom_range(1);
      int zone = $urandom_range(15);
      int extra = $urandom_range(3) == 0 ? $urandom_range(40) : 0;
      banks.push_back(bank);
      expect_result(zone, RESULT_GOOD);
      $display("sector %0d: gate in bank %0d zone %0d", s, bank, zone);
      run_gate(GATE_CLOCKS + extra, bank, zone);
      check_capture(data[s], bank, CHUNKS, $sformatf("sector %0d", s));
    end
  endtask

  task automatic scenario_errors();
    int base = packets_sent;
    words_t data[8];
    for (int i = 0; i < 8; i++) data[i] = random_words();

    $display("underrun before the packet starts");
    expect_result(1, RESULT_UNDERRUN);
    run_gate(GATE_CLOCKS, 0, 1);
    queue_packet(data[0]);
    queue_packet(data[1]);
    wait_sent(base + 2);
    repeat (200) @(posedge clk);
    expect_result(2, RESULT_GOOD);
    run_gate(GATE_CLOCKS, 1, 2);
    check_capture(data[1], 1, CHUNKS, "packet after the underrun");

    $display("short and long packets");
    queue_packet(data[2], 1000);
    queue_packet(data[3], 1030);
    wait_sent(base + 4);
    repeat (50) @(posedge clk);
    expect_result(3, RESULT_LENGTH_ERROR);
    run_gate(100, 0, 3);
    expect_result(3, RESULT_LENGTH_ERROR);
    run_gate(100, 0, 3);

    $display("ignored gate, then a gate that falls early");
    queue_packet(data[4]);
    queue_packet(data[5]);
    wait_sent(base + 6);
    repeat (200) @(posedge clk);
    expect_result(4, RESULT_GATE_OVERLAP);
    run_gate(1, 0, 4, 1, RESULT_GATE_OVERLAP);
    expect_result(5, RESULT_GATE_ERROR);
    run_gate(2000, 1, 5);
    check_capture(data[5], 1, 2000 - START_LATENCY + 1, "early fall");

    $display("underrun while the packet arrives");
    queue_packet(data[6]);
    wait_words(words_sent + 300);
    expect_result(6, RESULT_UNDERRUN);
    run_gate(GATE_CLOCKS, 0, 6);
    queue_packet(data[7]);
    wait_sent(base + 8);
    repeat (200) @(posedge clk);
    expect_result(7, RESULT_GOOD);
    run_gate(GATE_CLOCKS, 0, 7);
    check_capture(data[7], 0, CHUNKS, "packet after the late underrun");
  endtask

  task automatic scenario_reset();
    int base = packets_sent;
    words_t data[6];
    for (int i = 0; i < 6; i++) data[i] = random_words();

    $display("soft reset in the middle of a write and a packet");
    queue_packet(data[0]);
    queue_packet(data[1]);
    wait_sent(base + 1);
    repeat (200) @(posedge clk);
    wait_words(words_sent + 200);
    expect_result(1, RESULT_ABORTED);
    fork
      run_gate(GATE_CLOCKS, 0, 1);
      begin
        repeat (1000) @(posedge clk);
        cfg.chan_rst <= 1'b1;
        repeat (CHAN_RESET_CLOCKS) @(posedge clk);
        cfg.chan_rst <= 1'b0;
      end
    join_any
    // Drop the gate with the reset, as the gate unit does
    disable fork;
    gate.gate <= 1'b0;
    gate_seq++;
    repeat (GATE_GAP_MIN) @(posedge clk);
    if (captures.size() != 0) void'(captures.pop_front());
    queue_packet(data[2]);
    wait_sent(base + 3);
    repeat (200) @(posedge clk);
    expect_result(2, RESULT_GOOD);
    run_gate(GATE_CLOCKS, 0, 2);
    check_capture(data[2], 0, CHUNKS, "packet after soft reset");

    $display("soft reset between packets keeps the next packet");
    cfg.chan_rst <= 1'b1;
    repeat (CHAN_RESET_CLOCKS) @(posedge clk);
    cfg.chan_rst <= 1'b0;
    queue_packet(data[3]);
    wait_sent(base + 4);
    repeat (200) @(posedge clk);
    expect_result(3, RESULT_GOOD);
    run_gate(GATE_CLOCKS, 1, 3);
    check_capture(data[3], 1, CHUNKS, "packet after idle soft reset");

    $display("hard reset in the middle of a packet, then a packet in the first clock");
    queue_packet(data[4]);
    wait_words(words_sent + 500);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    wait (!in_packet);
    gap_percent = 0;
    queue_packet(data[5]);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    gate_seq = 0;
    wait_sent(packets_sent + 1);
    gap_percent = 30;
    repeat (200) @(posedge clk);
    expect_result(4, RESULT_GOOD);
    run_gate(GATE_CLOCKS, 0, 4);
    check_capture(data[5], 0, CHUNKS, "packet after hard reset");
  endtask

  task automatic scenario_held();
    int lost_before;
    int seen_before;
    int waited;
    $display("status port held while seven gates finish");
    while (expect_status.size() != 0) @(posedge clk);
    hold_status = 1'b1;
    repeat (2) @(posedge clk);
    lost_before = lost_count;
    seen_before = statuses_seen;
    for (int g = 0; g < 7; g++) begin
      if (g < 4) expect_result(8 + g, RESULT_GATE_OVERLAP);
      else $display("  gate seq %0d finds the queue full", gate_seq);
      run_gate(1, 0, 8 + g, 1, RESULT_GATE_OVERLAP);
    end
    repeat (4) @(posedge clk);
    if (statuses_seen != seen_before) fail("a status was taken while the port was held");
    if (lost_count - lost_before != 3) begin
      fail($sformatf("%0d lost statuses flagged, 3 expected", lost_count - lost_before));
    end
    $display("  %0d statuses dropped and flagged", lost_count - lost_before);
    hold_status = 1'b0;
    waited = 0;
    while (expect_status.size() != 0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (lost_count - lost_before != 3) fail("status_lost raised after the port was released");
  endtask

  // Main sequence

  initial begin
    int sectors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 4;
    void'($urandom(seed));
    $display("write path test: scenario %s, seed %0d, %0d lanes", scenario, seed, LANES);
    build_mod_table();

    for (int b = 0; b < 2; b++)
    for (int i = 0; i < 8; i++) precomp_bank[b][i] = PRECOMP_W'($urandom);
    precomp_on = $urandom_range(3) != 0;
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b] = '0;
      cfg.bank[b].wr.precomp = precomp_bank[b];
    end
    cfg.glb = '0;
    cfg.glb.precomp_enable = precomp_on;
    cfg.chan_rst = 1'b0;
    gate.gate = 1'b0;
    gate.start = 1'b0;
    gate.ignore = 1'b0;
    gate.ignore_result = RESULT_GATE_OVERLAP;
    gate.tag = '0;
    gate.seq = '0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (scenario)
      "random": scenario_random(sectors);
      "errors": scenario_errors();
      "reset":  scenario_reset();
      "held":   scenario_held();
      default: begin
        scenario_random(sectors);
        scenario_errors();
        scenario_reset();
        scenario_held();
      end
    endcase

    repeat (100) @(posedge clk);
    if (expect_status.size() != 0) fail($sformatf("%0d statuses missing", expect_status.size()));
    if (captures.size() != 0) fail($sformatf("%0d unexpected writes", captures.size()));
    if (u_field_monitor.sectors == 0) fail("field monitor saw no sector");
    $display("statuses %0d, field monitor sectors %0d, errors %0d", statuses_seen,
             u_field_monitor.sectors, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #20_000_000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
