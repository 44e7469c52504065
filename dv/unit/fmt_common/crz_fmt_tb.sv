// Format unit testbench

module crz_fmt_tb #(
    parameter int unsigned LANES = 8
);
  import crz_pkg::*;

  localparam int unsigned FRAME_DELAY = (LANES == 8) ? 48 : 84;
  localparam int unsigned GATE_LATENCY = 7;
  localparam int DETECT_LIMIT = SYNC_B_OFFSET;

  typedef struct {
    int unsigned seq;
    int unsigned zone;
    crz_result_e result;
    bit          captured;
    bit          has_data;
    int unsigned erased;
    int unsigned range_count;
    int unsigned first[ERASE_RANGES];
    int unsigned last[ERASE_RANGES];
    bit          aborted_ok;
  } record_t;

  typedef struct {
    int    cycle;
    string what;
  } pulse_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;
  int seed = 1;
  string scenario = "random";

  crz_cfg_if cfg (.clk(clk));
  crz_gate_if gate (.clk(clk));
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_if acq (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame (.clk(clk));
  crz_fmt_mgr_if mgr (.clk(clk));
  logic release_bank_valid;
  logic release_bank;

  crz_format #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (gate),
      .dec               (dec),
      .acq               (acq),
      .frame             (frame),
      .mgr               (mgr),
      .release_bank_valid(release_bank_valid),
      .release_bank      (release_bank)
  );

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Sector under test
  bit                code                  [];
  bit                erase                 [];
  logic        [7:0] sample                [];
  int                dec_cycle             [];
  int unsigned       seq_next = 100;
  int unsigned       sector_count = 0;

  // Expectations
  record_t           expect_rec            [$ ];
  pulse_t            expect_pulse          [$ ];
  int                frame_expect_first    [$ ];
  int                frame_expect_len      [$ ];
  logic        [7:0] frame_expect_y        [$ ] [];
  bit                frame_expect_e        [$ ] [];
  int                frame_expect_cycle0   [$ ];
  crz_ctx_t          frame_expect_ctx      [$ ];
  bit                grant_plan            [$ ];
  int                releases_expected = 0;
  int                releases_seen = 0;
  int                frames_seen = 0;
  int                records_seen = 0;

  // Parameters per bank
  crz_zone_t         bank_value            [2 ];

  function automatic record_t blank_record();
    record_t r;
    r.seq = 0;
    r.zone = 0;
    r.result = RESULT_GOOD;
    r.captured = 0;
    r.has_data = 0;
    r.erased = 0;
    r.range_count = 0;
    r.aborted_ok = 0;
    for (int i = 0; i < ERASE_RANGES; i++) begin
      r.first[i] = 0;
      r.last[i]  = 0;
    end
    return r;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Build one sector in the code domain
  function automatic void build_sector(int lead, int pre_len, int data_tail, int total_bits);
    int b;
    code   = new[total_bits];
    erase  = new[total_bits];
    sample = new[total_bits];
    for (int i = 0; i < total_bits; i++) begin
      code[i]   = 1'($urandom_range(0, 1));
      erase[i]  = 1'b0;
      sample[i] = 8'($urandom_range(0, 255));
    end
    b = lead;
    for (int i = 0; i < pre_len; i++) code[b+i] = 1'(i % 2);
    b += pre_len;
    for (int i = 0; i < SYNC_BITS; i++) code[b+i] = SYNC_MARK_A[SYNC_BITS-1-i];
    b += SYNC_BITS;
    for (int i = 0; i < GAP_BITS; i++) code[b+i] = 1'(i % 2);
    b += GAP_BITS;
    for (int i = 0; i < SYNC_BITS; i++) code[b+i] = SYNC_MARK_B[SYNC_BITS-1-i];
    b += SYNC_BITS + DATA_BITS;
    for (int i = 0; i < POSTAMBLE_BITS && b + i < total_bits; i++) code[b+i] = 1'(i % 2);
  endfunction

  // Reference outcome of one sector
  typedef struct {
    int preamble;
    bit flagged;
    int framed;
    int first;
    int decide_bit;
    int close_bit;
    bit missed;
  } outcome_t;

  function automatic outcome_t reference(crz_fmt_param_t p, crz_retry_e retry, int bits);
    outcome_t o;
    int t, run, eb, low_a, high_a, low_b, high_b, first, blind;
    bit have_a;
    o.preamble = -1;
    o.flagged = 0;
    o.framed = 0;
    o.first = 0;
    o.missed = 0;
    t = (p.preamble_threshold == 0) ? 1 : int'(p.preamble_threshold);
    run = 0;

    // Start the run at bit 2, because code bit 0 depends on the level before the gate
    for (int b = 2; b < DETECT_LIMIT && b < bits; b++) begin
      if (code[b] != code[b-1] && !erase[b] && !erase[b-1]) run++;
      else run = 0;
      if (run >= t) begin
        o.preamble = b;
        break;
      end
    end
    have_a = o.preamble >= 0;
    for (int b = 0; b < o.preamble; b++) if (erase[b]) o.flagged = 1;
    eb = 383;

    // Take each mark only where the margins allow it, from its written end - early to + 32 + late
    low_a  = (191 - int'(p.sync_early) > 95) ? 191 - int'(p.sync_early) : 95;
    high_a = 223 + int'(p.sync_late);
    low_b  = (eb - int'(p.sync_early) > 95) ? eb - int'(p.sync_early) : 95;
    high_b = 415 + int'(p.sync_late);
    blind  = (eb - int'(p.sync_early) > 360) ? eb - int'(p.sync_early) : 360;
    first  = (low_a < low_b) ? low_a : low_b;
    for (int q = first; have_a && q <= high_b; q++) begin
      if (q >= low_a && q <= high_a && distance_ok(q, SYNC_MARK_A, p)) begin
        o.framed = 1;
        o.first = q + 169;
        o.decide_bit = q;
        break;
      end
      if (q >= low_b && distance_ok(q, SYNC_MARK_B, p)) begin
        o.framed = 1;
        o.first = q - 23;
        o.decide_bit = q;
        break;
      end
    end

    // Decide a match behind the detection one clock after the detected bit
    if (o.framed && have_a && o.decide_bit / LANES <= o.preamble / LANES) begin
      o.decide_bit = (o.preamble / LANES + 1) * LANES;
    end
    if (!o.framed && !have_a) begin
      for (int q = blind; q <= high_b; q++) begin
        if (distance_ok(q, SYNC_MARK_B, p)) begin
          o.framed = 1;
          o.first = q - 23;
          o.decide_bit = q;
          break;
        end
      end
    end
    if (!o.framed && retry == RETRY_FORCE_SYNC) begin
      o.framed = 1;
      o.first = (have_a && !o.flagged) ? o.preamble - t - int'(code[o.preamble-t]) + 360 : 360;
      o.decide_bit = high_b;
    end
    if (o.framed) o.close_bit = o.first + FRAME_BITS - 1;
    else begin
      o.missed = 1;
      o.decide_bit = high_b;
      o.close_bit = high_b;
    end
    return o;
  endfunction

  // Transition bits s(b) = code[b] ^ code[b-1] against the mark's own transitions, with a code
  // bit of 1 taken ahead of the mark. s(0) and s(1) count as erased.
  function automatic bit distance_ok(int q, logic [31:0] mark, crz_fmt_param_t p);
    int d, n;
    logic [31:0] pattern;
    pattern = (mark ^ (mark >> 1)) ^ 32'h8000_0000;
    d = 0;
    n = 0;
    for (int i = 0; i < 32; i++) begin
      int b;
      b = q - 31 + i;
      if (b < 2 || erase[b] || erase[b-1]) continue;
      n++;
      if ((code[b] ^ code[b-1]) != pattern[31-i]) d++;
    end
    return (d <= int'(p.sync_max_distance)) && (n >= int'(p.sync_min_bits));
  endfunction

  // Erasure ranges of a complete frame
  function automatic void reference_ranges(int first, ref record_t r);
    int runs;
    bit prev;
    runs = 0;
    prev = 0;
    r.erased = 0;
    for (int i = 0; i < ERASE_RANGES; i++) begin
      r.first[i] = 0;
      r.last[i]  = 0;
    end
    for (int d = 0; d < DATA_BITS; d++) begin
      bit e;
      e = erase[first+FRAME_LEAD+d];
      if (e) begin
        r.erased++;
        if (!prev) begin
          runs++;
          if (runs <= ERASE_RANGES) r.first[runs-1] = d;
        end
        r.last[(runs>ERASE_RANGES)?ERASE_RANGES-1 : runs-1] = d;
      end
      prev = e;
    end
    if (r.erased > 16383) r.erased = 16383;
    r.range_count = (runs > ERASE_RANGES) ? ERASE_RANGES : runs;
  endfunction

  // Gate and decision drivers
  task automatic idle(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic ignored_gate(crz_result_e result);
    record_t r;
    @(negedge clk);
    gate.start = 1'b1;
    gate.ignore = 1'b1;
    gate.ignore_result = result;
    gate.seq = SEQ_W'(seq_next);
    gate.tag.zone = 4'd9;
    r = blank_record();
    r.seq = seq_next;
    r.zone = 9;
    r.result = result;
    expect_rec.push_back(r);
    seq_next++;
    @(negedge clk);
    gate.start  = 1'b0;
    gate.ignore = 1'b0;
  endtask

  // Run one read gate over the sector in code/erase/sample. Ahead of restart_clock the
  // decisions are held at 0, as from an FDTS whose start is still open.
  task automatic run_sector(int gate_bits, crz_retry_e retry, bit bank, bit grant, int ignore_at,
                            int reset_at, bit gate_now = 1'b0, int latency = GATE_LATENCY,
                            bit negate = 1'b0, int restart_clock = -1);
    outcome_t o;
    record_t r;
    crz_fmt_param_t p;
    int clocks, last_bit, fall_clock;
    bit x_prev;
    bit early;
    int zone;
    p = bank_value[bank].fmt;
    zone = int'($urandom_range(0, 15));
    clocks = (gate_bits + LANES - 1) / LANES;
    last_bit = clocks * LANES - 1;
    o = reference(p, retry, clocks * LANES);
    dec_cycle = new[clocks];

    r = blank_record();
    r.seq = seq_next;
    r.zone = zone;

    // Gate start ahead of the decisions, at once when the caller has just ended a reset
    if (!gate_now) @(negedge clk);
    gate.start = 1'b1;
    gate.ignore = 1'b0;
    gate.seq = SEQ_W'(seq_next);
    gate.tag.zone = ZONE_W'(zone);
    gate.tag.bank = bank;
    seq_next++;
    @(negedge clk);
    gate.start = 1'b0;
    repeat (latency - 1) @(negedge clk);

    // Work out the outcome before driving
    early = 0;
    if (o.close_bit > last_bit) early = 1;
    if (early) begin
      r.result = RESULT_GATE_ERROR;
      if (o.framed && o.decide_bit <= last_bit && o.first <= last_bit) begin
        grant_plan.push_back(grant);
        r.captured = grant;
        if (!grant) r.result = RESULT_OVERRUN;
      end
    end else if (o.missed) begin
      r.result = RESULT_SYNC_MISSED;
    end else begin
      grant_plan.push_back(grant);
      r.captured = grant;
      r.has_data = grant;
      r.result   = grant ? RESULT_GOOD : RESULT_OVERRUN;
      if (grant) reference_ranges(o.first, r);
    end
    if (reset_at < 0) expect_rec.push_back(r);
    else begin
      r.result = RESULT_ABORTED;
      r.captured = 0;
      r.has_data = 0;
      r.range_count = 0;
      r.erased = 0;
      expect_rec.push_back(r);
    end
    releases_expected++;

    // Predict the clock of every decision word
    for (int k = 0; k < clocks; k++) dec_cycle[k] = cycle + k;
    fall_clock = dec_cycle[clocks-1] + 1;

    // Acquisition pulses
    if (o.preamble >= 0) expect_pulse.push_back('{dec_cycle[o.preamble/LANES] + 3, "preamble"});
    if (o.framed && o.decide_bit <= last_bit) begin
      expect_pulse.push_back('{dec_cycle[o.decide_bit/LANES] + 5, "sync"});
    end
    if (reset_at >= 0) begin
    end else if (early) expect_pulse.push_back('{fall_clock + 5, "sector_end"});
    else expect_pulse.push_back('{dec_cycle[o.close_bit/LANES] + 5, "sector_end"});

    // Frame contents
    if (o.framed && o.decide_bit <= last_bit && o.first <= last_bit && grant) begin
      int len;
      logic [7:0] ys[];
      bit es[];
      crz_ctx_t ctx;
      len = early ? last_bit - o.first + 1 : int'(FRAME_BITS);
      ys  = new[len];
      es  = new[len];
      for (int f = 0; f < len; f++) begin
        ys[f] = sample[o.first+f];
        es[f] = erase[o.first+f];
      end
      ctx = '0;
      ctx.seq = SEQ_W'(r.seq);
      ctx.zone = ZONE_W'(zone);
      ctx.retry = retry;
      ctx.target = bank_value[bank].target;
      ctx.sd = bank_value[bank].sd;
      ctx.dec = bank_value[bank].dec;
      frame_expect_first.push_back(o.first);
      frame_expect_len.push_back(len);
      frame_expect_y.push_back(ys);
      frame_expect_e.push_back(es);
      frame_expect_cycle0.push_back(dec_cycle[o.first/LANES] + FRAME_DELAY);
      frame_expect_ctx.push_back(ctx);
    end
    // Drive the decisions, negated from an NRZ level of 1 ahead of the gate if asked
    x_prev = negate;
    for (int k = 0; k < clocks; k++) begin
      if (k == reset_at) break;
      dec.valid = 1'b1;
      dec.tag.start = (k == 0);
      dec.tag.bank = bank;
      dec.tag.zone = ZONE_W'(zone);
      dec.tag.retry = retry;
      dec.restart = (k == restart_clock);
      for (int i = 0; i < LANES; i++) begin
        int b;
        b = k * LANES + i;
        x_prev = code[b] ^ x_prev;
        dec.x[i] = (k < restart_clock) ? 1'b0 : x_prev;
        dec.erase[i] = erase[b];
        dec.y[i] = sample[b];
      end
      gate.start  = (k == ignore_at);
      gate.ignore = (k == ignore_at);
      if (k == ignore_at) begin
        record_t ri;
        gate.ignore_result = RESULT_GATE_OVERLAP;
        gate.seq = SEQ_W'(seq_next);
        gate.tag.zone = 4'd3;
        ri = blank_record();
        ri.seq = seq_next;
        ri.zone = 3;
        ri.result = (reset_at >= 0) ? RESULT_ABORTED : RESULT_GATE_OVERLAP;
        expect_rec.push_back(ri);
        seq_next++;
      end
      @(posedge clk);
      if (dec_cycle[k] != cycle) fail("testbench lost a clock");
      @(negedge clk);
      gate.start  = 1'b0;
      gate.ignore = 1'b0;
    end
    dec.valid = 1'b0;
    dec.tag.start = 1'b0;
    dec.restart = 1'b0;

    sector_count++;
  endtask

  // Manager model
  int unsigned slot_next = 0;
  logic        request_seen = 1'b0;
  bit          request_ok = 1'b1;

  always @(posedge clk) begin
    request_seen <= rst_n && mgr.alloc_req;
    if (rst_n && mgr.alloc_req) begin
      if (grant_plan.size() == 0) begin
        fail("unexpected slot request");
        request_ok <= 1'b1;
      end else request_ok <= grant_plan.pop_front();
    end
  end

  always @(negedge clk) begin
    mgr.alloc_ack <= request_seen;
    mgr.alloc_ok <= request_seen && request_ok;
    mgr.alloc_llr_slot <= 2'(slot_next % 3);
  end

  // Frame monitor
  int          frame_word = -1;
  int          frame_slot_expect = 0;
  int unsigned granted_slots         [$];

  always @(posedge clk) begin
    if (rst_n && mgr.alloc_ack && mgr.alloc_ok) begin
      granted_slots.push_back(slot_next % 3);
      slot_next++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && frame.valid && !(frame_word == -2 && !frame.first)) begin
      if (!frame.ready) fail("frame valid without ready");
      if (frame.first) begin
        if (frame_word >= 0) fail("frame.first inside a frame");
        frame_word = 0;
        if (frame_expect_len.size() == 0) fail("unexpected frame");
        else if (cycle != frame_expect_cycle0[0]) begin
          fail($sformatf("frame start at %0d, expected %0d", cycle, frame_expect_cycle0[0]));
        end
        if (granted_slots.size() != 0) frame_slot_expect = int'(granted_slots.pop_front());
      end
      if (frame_word < 0) fail("frame data without first");
      else if (frame_expect_len.size() != 0) begin
        int len;
        len = frame_expect_len[0];
        if (frame.llr_slot != 2'(frame_slot_expect)) fail("frame llr_slot");
        if (frame.ctx != frame_expect_ctx[0]) fail("frame ctx");
        for (int i = 0; i < LANES; i++) begin
          int f;
          f = frame_word * LANES + i;
          if (f < len) begin
            if (frame.y[i] != frame_expect_y[0][f] || frame.erase[i] != frame_expect_e[0][f]) begin
              fail($sformatf(
                   "frame bit %0d: got y %0d e %0d, expected y %0d e %0d",
                   f,
                   frame.y[i],
                   frame.erase[i],
                   frame_expect_y[0][f],
                   frame_expect_e[0][f]
                   ));
            end
          end else if (frame.y[i] != 0 || frame.erase[i] != 0) begin
            fail("frame lane past the end is not zero");
          end
        end
        if (frame.last != ((frame_word + 1) * LANES >= len)) begin
          fail($sformatf("frame.last at word %0d of %0d bits", frame_word, len));
        end
        if (frame.last) begin
          frame_expect_first.pop_front();
          frame_expect_len.pop_front();
          frame_expect_y.pop_front();
          frame_expect_e.pop_front();
          frame_expect_cycle0.pop_front();
          frame_expect_ctx.pop_front();
          frames_seen++;
          frame_word = -1;
        end else frame_word++;
      end
    end
  end

  // Record monitor
  always @(posedge clk) begin
    if (rst_n && mgr.rec_valid) begin
      record_t e;
      records_seen++;
      if (expect_rec.size() == 0) fail("unexpected record");
      else begin
        e = expect_rec.pop_front();
        if (mgr.rec_seq != SEQ_W'(e.seq) || mgr.rec_zone != ZONE_W'(e.zone) ||
            mgr.rec_result != e.result || mgr.rec_captured != e.captured ||
            mgr.rec_has_data != e.has_data) begin
          fail($sformatf(
               "record seq %0d: got seq %0d result %0d cap %0d data %0d, expected seq %0d result %0d cap %0d data %0d",
               e.seq,
               mgr.rec_seq,
               mgr.rec_result,
               mgr.rec_captured,
               mgr.rec_has_data,
               e.seq,
               e.result,
               e.captured,
               e.has_data
               ));
        end
        if (e.has_data) begin
          if (mgr.rec_erased_bits != 14'(e.erased) ||
              mgr.rec_range_count != 5'(e.range_count)) begin
            fail($sformatf(
                 "record seq %0d: erased %0d ranges %0d, expected %0d and %0d",
                 e.seq,
                 mgr.rec_erased_bits,
                 mgr.rec_range_count,
                 e.erased,
                 e.range_count
                 ));
          end
          for (int i = 0; i < int'(e.range_count); i++) begin
            if (mgr.rec_ranges[i].first != POS_W'(e.first[i]) ||
                mgr.rec_ranges[i].last != POS_W'(e.last[i])) begin
              fail($sformatf(
                   "record seq %0d range %0d: %0d..%0d, expected %0d..%0d",
                   e.seq,
                   i,
                   mgr.rec_ranges[i].first,
                   mgr.rec_ranges[i].last,
                   e.first[i],
                   e.last[i]
                   ));
            end
          end
        end
      end
    end
  end

  // Pulse monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (release_bank_valid) releases_seen++;
      if (acq.preamble) check_pulse("preamble");
      if (acq.sync) check_pulse("sync");
      if (acq.sector_end) check_pulse("sector_end");
    end
  end

  function automatic void check_pulse(string what);
    for (int i = 0; i < expect_pulse.size(); i++) begin
      if (expect_pulse[i].what == what && expect_pulse[i].cycle == cycle) begin
        expect_pulse.delete(i);
        return;
      end
    end
    fail($sformatf("unexpected acq.%s", what));
  endfunction

  // Scenarios
  function automatic void set_banks(int early, int late, int threshold, int max_distance,
                                    int min_bits);
    for (int b = 0; b < 2; b++) begin
      crz_zone_t z;
      for (int w = 0; w < $bits(crz_zone_t) / 32 + 1; w++) begin
        z = crz_zone_t'({z, $urandom()});
      end
      z.fmt.sync_early = 8'(early);
      z.fmt.sync_late = 8'(late);
      z.fmt.preamble_threshold = 8'(threshold);
      z.fmt.sync_max_distance = 6'(max_distance);
      z.fmt.sync_min_bits = 6'(min_bits);
      bank_value[b] = z;
      cfg.bank[b] = z;
    end
  endfunction

  task automatic sector_window_sweep();
    int early, late;
    early = int'(bank_value[0].fmt.sync_early);
    late  = int'(bank_value[0].fmt.sync_late);
    $display("whole sector at the early margin and around it");
    for (int shift = -2; shift <= 2; shift++) begin
      outcome_t o;
      int length;
      length = PREAMBLE_BITS - early + shift;
      build_sector(0, length, 0, SECTOR_BITS + 64);
      o = reference(bank_value[length%2].fmt, RETRY_NORMAL,
                    SECTOR_BITS + length - PREAMBLE_BITS + 16);
      if (o.framed != (length >= PREAMBLE_BITS - early)) begin
        fail($sformatf("sector %0d bits early: reference framed %0d", PREAMBLE_BITS - length,
                       o.framed));
      end
      run_sector(SECTOR_BITS + length - PREAMBLE_BITS + 16, RETRY_NORMAL, 1'(length % 2), 1'b1, -1,
                 -1);
      idle(10);
    end
    $display("mark B at the last position of window A and one past it, mark A erased");
    for (int lead = 415 + late - 383 - 2; lead <= 415 + late - 383 + 1; lead++) begin
      build_sector(lead, PREAMBLE_BITS, 0, SECTOR_BITS + 128);
      for (int i = lead + SYNC_A_OFFSET; i < lead + SYNC_A_OFFSET + SYNC_BITS; i++) erase[i] = 1'b1;
      run_sector(SECTOR_BITS + lead + 16, (lead % 2) ? RETRY_FORCE_SYNC : RETRY_NORMAL, 1'b0, 1'b1,
                 -1, -1);
      idle(10);
    end
    $display("runs that start late in the preamble");
    for (int n = 0; n < 4; n++) begin
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      for (int i = 0; i < 40 + 30 * n; i++) code[i] = 1'($urandom_range(0, 1));
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n % 2), 1'b1, -1, -1);
      idle(10);
    end
    $display("decision errors and one-bit slips inside the detected run");
    for (int n = 0; n < 4; n++) begin
      int at;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      at = 60 + 20 * n;
      if (n % 2 == 0) begin
        code[at] = !code[at];
        code[at+1] = !code[at+1];
        code[at+9] = !code[at+9];
        code[at+10] = !code[at+10];
      end else begin
        for (int i = at; i < PREAMBLE_BITS; i++) code[i] = 1'((i + 1) % 2);
        code[at+12] = !code[at+12];
        code[at+13] = !code[at+13];
      end
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n % 2), 1'b1, -1, -1);
      idle(10);
    end
    $display("runs detected in the gap field");
    for (int n = 0; n < 4; n++) begin
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      for (int i = 0; i < SYNC_A_OFFSET + SYNC_BITS + 8 * n; i++) begin
        code[i] = 1'($urandom_range(0, 1));
        if (i % 5 == 4) code[i] = code[i-1];
      end
      run_sector(SECTOR_BITS + 16, (n == 3) ? RETRY_FORCE_SYNC : RETRY_NORMAL, 1'(n % 2), 1'b1, -1,
                 -1);
      idle(10);
    end
    $display("mark A behind a run detected late");
    for (int n = 0; n < 11; n++) begin
      int gap_break, a_end;
      outcome_t o;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      gap_break = (n == 8) ? 140 : (n == 6) ? 80 : 8 * (n % 3);
      a_end = SYNC_A_OFFSET + SYNC_BITS - 1;

      // Break the preamble, and the start of the gap field for a later detection
      for (int i = 0; i < ((n == 9) ? 144 : PREAMBLE_BITS); i++) begin
        code[i] = 1'($urandom_range(0, 1));
        if (i % 5 == 4) code[i] = code[i-1];
      end

      // Start the run at bit 144 so that mark A ends one clock or more after the detection
      if (n == 9) code[143] = code[144];
      for (int i = a_end + 1; i < a_end + 1 + gap_break; i++) begin
        code[i] = 1'($urandom_range(0, 1));
        if (i % 5 == 4) code[i] = code[i-1];
      end

      // Corrupt mark B beyond the limit
      if (n >= 1 && n <= 3 || n == 5 || n == 9) begin
        for (int i = 0; i < 6; i++) code[SYNC_B_OFFSET+3*i] ^= 1'b1;
      end

      // Put exactly four or five transition errors into mark A
      if (n == 2 || n == 3) spoil_mark(SYNC_A_OFFSET, n + 2, 0);

      // Move mark A to the early margin and one bit past it
      if (n == 4 || n == 5) begin
        int shift;
        shift = early + n - 4;
        for (int i = 0; i < SYNC_BITS; i++) code[SYNC_A_OFFSET-shift+i] = SYNC_MARK_A[SYNC_BITS-1-i];
        for (int i = a_end - shift + 1; i <= a_end; i++) begin
          code[i] = 1'($urandom_range(0, 1));
          if (i % 5 == 4) code[i] = code[i-1];
        end
      end

      // Put a copy of mark B in the gap field, or over the end of the preamble and most of
      // mark A, behind the detection. Mark B must still frame the sector at its own place.
      if (n == 6 || n == 10) begin
        for (int i = 0; i < 12; i++) code[SYNC_A_OFFSET+2*i] ^= 1'b1;
        for (int i = 0; i < SYNC_BITS; i++) begin
          code[((n == 6) ? a_end + 20 : a_end - 41)+i] = SYNC_MARK_B[SYNC_BITS-1-i];
        end
      end
      o = reference(bank_value[n%2].fmt, RETRY_NORMAL, SECTOR_BITS + 16);
      $display("  case %0d: detection at bit %0d, %s, decided at bit %0d", n, o.preamble,
               o.framed ? $sformatf("frame from bit %0d", o.first) : "no match", o.decide_bit);
      if ((n == 6 || n == 10) && !(o.framed && o.first == 360 && o.preamble > a_end)) begin
        fail($sformatf("case %0d: reference frames %0d at bit %0d after a detection at bit %0d",
                       n, o.framed, o.first, o.preamble));
      end
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n % 2), 1'b1, -1, -1);
      idle(10);
    end
    $display("gate falling right after a late detection");
    for (int n = 0; n < 2; n++) begin
      outcome_t o;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      for (int i = 0; i < PREAMBLE_BITS; i++) begin
        code[i] = 1'($urandom_range(0, 1));
        if (i % 5 == 4) code[i] = code[i-1];
      end
      o = reference(bank_value[n].fmt, RETRY_NORMAL, SECTOR_BITS);
      run_sector((o.preamble / LANES + n) * LANES + LANES, RETRY_NORMAL, 1'(n), 1'b1, -1, -1);
      idle(10);
    end
    $display("moving mark B through the gap field with mark A erased");
    for (int delta = -early - 1; delta <= late + 1; delta++) begin
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      for (int i = SYNC_B_OFFSET; i < SYNC_B_OFFSET + SYNC_BITS; i++) code[i] = 1'b0;
      for (int i = 0; i < SYNC_BITS; i++) begin
        code[SYNC_B_OFFSET+delta+i] = SYNC_MARK_B[SYNC_BITS-1-i];
      end
      for (int i = SYNC_A_OFFSET - 40; i < SYNC_A_OFFSET + SYNC_BITS + 40; i++) erase[i] = 1'b1;
      run_sector(SECTOR_BITS + delta + 16, RETRY_NORMAL, 1'b1, 1'b1, -1, -1);
      idle(10);
    end
    $display("copy of mark A at the late end of its range and one past it, mark A spoiled");
    for (int delta = late + SYNC_BITS - 1; delta <= late + SYNC_BITS + 1; delta++) begin
      outcome_t o;
      int a_end;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      a_end = SYNC_A_OFFSET + SYNC_BITS - 1;
      for (int i = 0; i < 12; i++) code[SYNC_A_OFFSET+2*i] ^= 1'b1;
      for (int i = 0; i < SYNC_BITS; i++) code[a_end+delta-31+i] = SYNC_MARK_A[SYNC_BITS-1-i];
      o = reference(bank_value[0].fmt, RETRY_NORMAL, SECTOR_BITS + 16);
      if (o.first != ((delta <= late + SYNC_BITS) ? a_end + delta + 169 : 360)) begin
        fail($sformatf("mark A copy %0d bits late: reference frames at bit %0d", delta, o.first));
      end
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'b0, 1'b1, -1, -1);
      idle(10);
    end
  endtask

  task automatic sector_missed();
    $display("both marks corrupted, normal and forced");
    for (int n = 0; n < 4; n++) begin
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      for (int i = 0; i < 12; i++) begin
        code[SYNC_A_OFFSET+2*i] ^= 1'b1;
        code[SYNC_B_OFFSET+2*i] ^= 1'b1;
      end
      run_sector(SECTOR_BITS + 16, (n % 2) ? RETRY_FORCE_SYNC : RETRY_NORMAL, 1'(n / 2), 1'b1, -1,
                 -1);
      idle(12);
    end
    $display("no preamble or gap run, mark B framed from the gate");
    build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
    for (int i = 0; i < SYNC_B_OFFSET; i++) erase[i] = (i % 9 == 4);
    run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'b0, 1'b1, -1, -1);
    idle(12);
  endtask

  task automatic sector_erasures();
    int base;
    base = DATA_OFFSET;
    $display("erasure ranges: few, sixteen, many, alternating, edges");
    for (int n = 0; n < 6; n++) begin
      int runs;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      runs = (n == 0) ? 3 : (n == 1) ? 16 : (n == 2) ? 17 : 40;
      if (n < 4) begin
        for (int r = 0; r < runs; r++) begin
          int start, len;
          start = base + r * 900 + int'($urandom_range(0, 400));
          len   = (n == 3) ? 1 : int'($urandom_range(1, 200));
          for (int i = 0; i < len; i++) erase[start+i] = 1'b1;
        end
      end else if (n == 4) begin
        for (int i = 0; i < 64; i++) erase[base+i] = (i % 2 == 0);
        for (int i = DATA_BITS - 5; i < DATA_BITS + 10; i++) erase[base+i] = 1'b1;
        for (int i = -30; i < 0; i++) erase[base+i] = 1'b1;
      end else begin
        for (int i = 0; i < DATA_BITS; i++) erase[base+i] = 1'b1;
      end
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n % 2), 1'b1, -1, -1);
      idle(9);
    end
  endtask

  task automatic sector_gates();
    int cut[6];
    $display("early gate falls and ignored gates");
    cut = '{100, 250, 400, 2000, SECTOR_BITS - 1, SECTOR_BITS - 30};
    for (int n = 0; n < 6; n++) begin
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      ignored_gate(RESULT_ZONE_NOT_READY);
      run_sector(cut[n], RETRY_NORMAL, 1'(n % 2), 1'b1, (n == 3) ? 40 : -1, -1);
      idle(9);
    end
    $display("refused slots");
    for (int n = 0; n < 3; n++) begin
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      run_sector((n == 2) ? 3000 : SECTOR_BITS + 16, RETRY_NORMAL, 1'b0, 1'b0, -1, -1);
      idle(9);
    end
  endtask

  // Hold a reset for its length and release it on a falling edge, so that whatever the caller
  // drives next is sampled in the first clock after the reset.
  task automatic pulse_reset(bit hard);
    @(negedge clk);
    if (hard) rst_n = 1'b0;
    else cfg.chan_rst = 1'b1;
    repeat (hard ? 5 : CHAN_RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    cfg.chan_rst = 1'b0;
  endtask

  // Open a gate whose decisions a soft reset will cut off
  task automatic aborted_gate();
    record_t r;
    @(negedge clk);
    gate.start = 1'b1;
    gate.ignore = 1'b0;
    gate.seq = SEQ_W'(seq_next);
    gate.tag.zone = 4'd5;
    gate.tag.bank = 1'b0;
    r = blank_record();
    r.seq = seq_next;
    r.zone = 5;
    r.result = RESULT_ABORTED;
    expect_rec.push_back(r);
    seq_next++;
    @(negedge clk);
    gate.start = 1'b0;
  endtask

  // Drive a decision sector that no gate waits for. It is forced to sync, so any search of it
  // would show as a pulse, a slot request or a record.
  task automatic run_orphan(int gate_bits);
    bit x_prev;
    x_prev = 1'b0;
    for (int k = 0; k < (gate_bits + LANES - 1) / LANES; k++) begin
      dec.valid = 1'b1;
      dec.tag.start = (k == 0);
      dec.tag.bank = 1'b0;
      dec.tag.zone = 4'd5;
      dec.tag.retry = RETRY_FORCE_SYNC;
      for (int i = 0; i < LANES; i++) begin
        x_prev = code[k*LANES+i] ^ x_prev;
        dec.x[i] = x_prev;
        dec.erase[i] = erase[k*LANES+i];
        dec.y[i] = sample[k*LANES+i];
      end
      @(negedge clk);
    end
    dec.valid = 1'b0;
    dec.tag.start = 1'b0;
  endtask

  // Forget what a soft reset cut off
  function automatic void drop_expectations();
    grant_plan.delete();
    expect_pulse.delete();
    frame_expect_first.delete();
    frame_expect_len.delete();
    frame_expect_y.delete();
    frame_expect_e.delete();
    frame_expect_cycle0.delete();
    frame_expect_ctx.delete();
    granted_slots.delete();
    frame_word = -2;
  endfunction

  // Let the frame and record of a sector leave before the next reset
  localparam int SETTLE = FRAME_DELAY + 100;

  task automatic sector_reset();
    $display("gate in the first clock after a hard reset, decisions one clock later");
    build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
    pulse_reset(1'b1);
    run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'b0, 1'b1, -1, -1, 1'b1, 1);
    idle(SETTLE);

    $display("soft reset in the middle of a sector");
    build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
    run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'b1, 1'b1, 30, 1500);
    drop_expectations();

    $display("gate in the first clock after the soft reset");
    build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
    pulse_reset(1'b0);
    run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'b1, 1'b1, -1, -1, 1'b1);
    idle(SETTLE);

    $display("decision sector in the first clock after a soft reset, its gate aborted");
    build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
    aborted_gate();
    pulse_reset(1'b0);
    run_orphan(SECTOR_BITS + 16);
    idle(SETTLE);

    $display("gate in the first clock after a soft reset between sectors, decisions next clock");
    build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
    pulse_reset(1'b0);
    run_sector(SECTOR_BITS + 16, RETRY_FORCE_SYNC, 1'b0, 1'b1, -1, -1, 1'b1, 1);
    idle(SETTLE);

    $display("gate in the first clock after a hard reset");
    build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
    pulse_reset(1'b1);
    run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'b1, 1'b1, -1, -1, 1'b1);
    idle(SETTLE);

    $display("normal sector");
    build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
    run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'b0, 1'b1, -1, -1);
  endtask

  // Spoil a mark at its nominal place by exactly the given number of transition bits, and erase
  // exactly the given number of them. A run of flipped code bits changes the transitions at its
  // two ends only, so the flips are made as runs between the chosen transitions.
  function automatic void spoil_mark(int offset, int flips, int erasures);
    int last;
    int place[$];
    last = offset + SYNC_BITS - 1;

    // Erase a run that ends on the last bit, or a run one bit shorter inside the mark
    if (erasures > 1 && $urandom_range(0, 1) == 1) begin
      int start;
      start = offset + int'($urandom_range(0, SYNC_BITS - erasures));
      for (int i = start; i < start + erasures - 1; i++) erase[i] = 1'b1;
    end else begin
      for (int i = last - erasures + 1; i <= last; i++) erase[i] = 1'b1;
    end

    // Pick the transitions among the unerased ones
    for (int i = offset; i <= last; i++) if (!erase[i] && !erase[i-1]) place.push_back(i);
    place.shuffle();
    place = place[0:flips-1];
    place.sort();

    // Flip the code bits between pairs, and through the last bit for an odd count
    for (int j = 0; j < flips; j += 2) begin
      int stop;
      stop = (j + 1 < flips) ? place[j+1] - 1 : last;
      for (int i = place[j]; i <= stop; i++) code[i] = !code[i];
    end
  endfunction

  // Miss mark A by erasing it or by one transition past the distance limit
  function automatic void miss_mark_a(bit by_erasure, int max_distance);
    if (by_erasure) begin
      for (int i = SYNC_A_OFFSET - 40; i < SYNC_A_OFFSET + SYNC_BITS + 40; i++) erase[i] = 1'b1;
    end else begin
      spoil_mark(SYNC_A_OFFSET, max_distance + 1, 0);
    end
  endfunction

  // Mark B alone at the distance limit, then one step past each limit
  task automatic sector_mark_b();
    int distances[6] = '{1, 2, 3, 4, 5, 6};
    int min_bits[6] = '{32, 30, 26, 24, 22, 20};
    int nominal_b = SYNC_B_OFFSET + SYNC_BITS - 1;

    distances.shuffle();
    for (int n = 0; n < 6; n++) begin
      int limit = distances[n];
      int minimum = min_bits[n];
      int erasures = SYNC_BITS - minimum;
      outcome_t o;

      set_banks(16, 16, 16, limit, minimum);
      $display("mark B alone: %0d differences allowed, %0d unerased bits needed", limit, minimum);

      // Frame on mark B at exactly both limits. Draw the spoiled bits again while they let a
      // shifted copy of mark B match earlier in the window, because that sector is framed early by
      // the specified search and does not show the limit.
      for (int draw = 0; draw < 20; draw++) begin
        build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
        miss_mark_a(n % 2 == 0, limit);
        spoil_mark(SYNC_B_OFFSET, limit, erasures);
        o = reference(bank_value[n%2].fmt, RETRY_NORMAL, SECTOR_BITS + 16);
        if (o.framed && o.decide_bit == nominal_b) break;
        $display("mark B alone: draw %0d frames at bit %0d, drawing again", draw, o.decide_bit);
      end
      if (!o.framed || o.decide_bit != nominal_b)
        fail($sformatf(
             "case %0d: sector is not framed on mark B at bit %0d (framed %0d at %0d)",
             n,
             nominal_b,
             o.framed,
             o.decide_bit
             ));
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n % 2), 1'b1, -1, -1);
      idle(10);

      // One difference too many
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      miss_mark_a(n % 2 == 1, limit);
      spoil_mark(SYNC_B_OFFSET, limit + 1, erasures);
      o = reference(bank_value[n%2].fmt, RETRY_NORMAL, SECTOR_BITS + 16);
      if (o.framed && o.decide_bit == nominal_b)
        fail($sformatf("case %0d: over-distance mark B still matches", n));
      $display("mark B alone: %0d differences give %s", limit + 1, o.missed ? "a miss" : $sformatf
               ("a frame at bit %0d", o.first));
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n % 2), 1'b1, -1, -1);
      idle(10);

      // One unerased bit too few
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      miss_mark_a(1'b1, limit);
      spoil_mark(SYNC_B_OFFSET, 0, erasures + 1);
      o = reference(bank_value[n%2].fmt, RETRY_NORMAL, SECTOR_BITS + 16);
      if (o.framed && o.decide_bit == nominal_b)
        fail($sformatf("case %0d: mark B with too few bits still matches", n));
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n % 2), 1'b1, -1, -1);
      idle(10);
    end
  endtask

  // Erase a span of bits, clipped to the sector
  function automatic void erase_span(int first, int last);
    for (int i = first; i <= last; i++) if (i >= 0 && i < erase.size()) erase[i] = 1'b1;
  endfunction

  // Report a sector of the flagged scenario before it runs
  function automatic void show_flagged(string what, int bank, crz_retry_e retry, int bits);
    outcome_t o;
    string mark;
    string outcome;
    o = reference(bank_value[bank].fmt, retry, bits);
    mark = o.flagged ? " (flagged)" : "";
    outcome = o.framed ? $sformatf("frame from bit %0d", o.first) : "no frame";
    $display("  %s: detection at bit %0d%s, %s", what, o.preamble, mark, outcome);
  endfunction

  task automatic sector_flagged();
    int late;
    int spans[3][2] = '{'{0, 40}, '{30, 100}, '{25, 159}};
    string names[3] = '{"start", "middle", "end"};
    string mark_a_names[3] = '{"read", "corrupted", "erased"};
    string what;

    // Keep the run longer than the clean bits ahead of every span
    set_banks(16, 16, 32, 4, 24);
    late = int'(bank_value[0].fmt.sync_late);

    $display("erased spans over the preamble, with mark A read, corrupted and erased");
    for (int n = 0; n < 9; n++) begin
      int span = n % 3;
      int variant = n / 3;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      erase_span(spans[span][0], spans[span][1]);
      if (variant == 1) begin
        for (int i = 0; i < 6; i++) code[SYNC_A_OFFSET+5*i] ^= 1'b1;
      end else if (variant == 2) begin
        erase_span(SYNC_A_OFFSET, SYNC_A_OFFSET + SYNC_BITS - 1);
      end
      what = $sformatf("preamble %s erased, mark A %s", names[span], mark_a_names[variant]);
      show_flagged(what, n % 2, RETRY_NORMAL, SECTOR_BITS + 16);
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n % 2), 1'b1, -1, -1);
      idle(10);
    end

    $display("one erased bit just before and just after the detected run");
    for (int n = 0; n < 4; n++) begin
      outcome_t o;
      crz_retry_e retry;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      o = reference(bank_value[n%2].fmt, RETRY_NORMAL, SECTOR_BITS + 16);

      // Put the erased bit T + 1 bits ahead of the new detection, the nearest it can be
      if (n < 2) begin
        erase[5] = 1'b1;
        what = "bit before the run";
      end else begin
        erase[o.preamble+1] = 1'b1;
        what = "bit after the run";
      end
      retry = RETRY_NORMAL;
      if (n % 2 == 1) begin
        for (int i = 0; i < 12; i++) begin
          code[SYNC_A_OFFSET+2*i] ^= 1'b1;
          code[SYNC_B_OFFSET+2*i] ^= 1'b1;
        end
        what  = {what, ", both marks corrupted, forced"};
        retry = RETRY_FORCE_SYNC;
      end
      show_flagged(what, n % 2, retry, SECTOR_BITS + 16);
      run_sector(SECTOR_BITS + 16, retry, 1'(n % 2), 1'b1, -1, -1);
      idle(10);
    end

    $display("both marks corrupted after a flagged detection, forced and normal");
    for (int n = 0; n < 4; n++) begin
      crz_retry_e retry;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      erase_span(spans[n%3][0], spans[n%3][1]);
      for (int i = 0; i < 12; i++) begin
        code[SYNC_A_OFFSET+2*i] ^= 1'b1;
        code[SYNC_B_OFFSET+2*i] ^= 1'b1;
      end
      retry = (n < 3) ? RETRY_FORCE_SYNC : RETRY_NORMAL;
      what  = $sformatf("preamble %s erased, %s", names[n%3], (n < 3) ? "forced" : "normal");
      show_flagged(what, n % 2, retry, SECTOR_BITS + 16);
      run_sector(SECTOR_BITS + 16, retry, 1'(n % 2), 1'b1, -1, -1);
      idle(12);
    end

    $display("mark B at the last position of window A and one past it after a flagged detection");
    for (int lead = 415 + late - 383 - 1; lead <= 415 + late - 383 + 1; lead++) begin
      crz_retry_e retry;
      build_sector(lead, PREAMBLE_BITS, 0, SECTOR_BITS + 128);
      erase_span(lead + 5, lead + 50);
      erase_span(lead + SYNC_A_OFFSET, lead + SYNC_A_OFFSET + SYNC_BITS - 1);
      retry = (lead % 2) ? RETRY_FORCE_SYNC : RETRY_NORMAL;
      show_flagged($sformatf("mark B ends at bit %0d", lead + 383), 0, retry,
                   SECTOR_BITS + lead + 16);
      run_sector(SECTOR_BITS + lead + 16, retry, 1'b0, 1'b1, -1, -1);
      idle(10);
    end

    $display("erased gate lead ahead of the preamble");
    for (int n = 0; n < 2; n++) begin
      crz_retry_e retry;
      build_sector(24, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      erase_span(0, 23);
      retry = RETRY_NORMAL;
      what  = "marks read";
      if (n == 1) begin
        for (int i = 0; i < 12; i++) begin
          code[24+SYNC_A_OFFSET+2*i] ^= 1'b1;
          code[24+SYNC_B_OFFSET+2*i] ^= 1'b1;
        end
        retry = RETRY_FORCE_SYNC;
        what  = "marks corrupted, forced";
      end
      show_flagged(what, n, retry, SECTOR_BITS + 40);
      run_sector(SECTOR_BITS + 40, retry, 1'(n), 1'b1, -1, -1);
      idle(10);
    end

    $display("asperity across mark A that starts just after the detection");
    for (int n = 0; n < 2; n++) begin
      outcome_t o;
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      for (int i = 0; i < 100 + 20 * n; i++) code[i] = 1'($urandom_range(0, 1));
      o = reference(bank_value[n].fmt, RETRY_NORMAL, SECTOR_BITS + 16);
      erase_span(o.preamble + 1, SYNC_A_OFFSET + SYNC_BITS + 40);
      show_flagged($sformatf("erased from bit %0d", o.preamble + 1), n, RETRY_NORMAL,
                   SECTOR_BITS + 16);
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(n), 1'b1, -1, -1);
      idle(10);
    end
  endtask

  task automatic sector_polarity();
    int leads[3] = '{0, 1, 6};
    outcome_t o;

    set_banks(16, 16, 32, 4, 24);
    $display("both marks spoiled, forced frame, read as written and negated");
    for (int n = 0; n < 10; n++) begin
      int lead, level, written;
      bit negate;
      lead = leads[(n+2)/4];
      level = (n >= 2) ? (n / 2) % 2 : 0;
      negate = 1'(n % 2);
      written = lead + 360;
      build_sector(lead, PREAMBLE_BITS, 0, SECTOR_BITS + 64);

      // Hold the track ahead of the sector at one NRZ level. The write starts from level 0, so
      // a track at level 1 turns the first preamble code bit into a 1 as read.
      for (int i = 0; i < lead; i++) code[i] = (i == 0) ? 1'(level) : 1'b0;
      if (lead > 0) code[lead] = 1'(level);

      // Flip three code bits inside each mark, which is 6 transition bits apart from it
      for (int i = 0; i < 3; i++) begin
        code[lead+SYNC_A_OFFSET+8+6*i] ^= 1'b1;
        code[lead+SYNC_B_OFFSET+8+6*i] ^= 1'b1;
      end

      // Check the case against the written sector before the unit sees it
      o = reference(bank_value[n%2].fmt, RETRY_NORMAL, SECTOR_BITS + lead + 16);
      if (o.framed) fail($sformatf("lead %0d: a spoiled mark still matches at bit %0d", lead,
                                   o.decide_bit));
      o = reference(bank_value[n%2].fmt, RETRY_FORCE_SYNC, SECTOR_BITS + lead + 16);
      if (o.first != written) begin
        fail($sformatf("lead %0d: reference frames bit %0d, written at bit %0d", lead, o.first,
                       written));
      end
      $display("  lead %0d, level %0d, %s: detection at bit %0d, frame from bit %0d", lead, level,
               negate ? "negated" : "as written", o.preamble, written);
      run_sector(SECTOR_BITS + lead + 16, RETRY_FORCE_SYNC, 1'(n % 2), 1'b1, -1, -1, 1'b0,
                 GATE_LATENCY, negate);
      idle(12);
    end
  endtask

  // Read a flat start through an FDTS that keeps its start open. The decisions stay 0 up to the
  // clock before the scan that sees the first transition, and that clock carries dec.restart.
  // With a preamble threshold of 1 or 2 a code bit of 1 at the jump would start a detection
  // there. A threshold of 1 can detect the flat-to-preamble edge itself, so its forced frame
  // need not lie on the written bit.
  task automatic sector_restart();
    int leads[11] = '{0, 1, 2, 3, 7, 10, 15, 18, 21, 28, 32};
    int thresholds[3] = '{2, 1, 32};
    int restarts;
    outcome_t o;

    restarts = 0;
    for (int t = 0; t < 3; t++) begin
      set_banks(16, 16, thresholds[t], 4, 24);
      $display("flat starts, preamble threshold %0d, both marks spoiled, forced frame",
               thresholds[t]);
      for (int n = 0; n < 44; n++) begin
        int lead, level, written, first, restart_clock;
        bit negate;
        if (thresholds[t] == 1 && n % 4 != 2) continue;
        lead = leads[n/4];
        level = (n / 2) % 2;
        negate = 1'(n % 2);
        written = lead + 360;
        build_sector(lead, PREAMBLE_BITS, 0, SECTOR_BITS + 64);

        // Hold the track ahead of the sector at one NRZ level, as in the polarity scenario
        for (int i = 0; i < lead; i++) code[i] = (i == 0) ? 1'(level) : 1'b0;
        if (lead > 0) code[lead] = 1'(level);
        for (int i = 0; i < 3; i++) begin
          code[lead+SYNC_A_OFFSET+8+6*i] ^= 1'b1;
          code[lead+SYNC_B_OFFSET+8+6*i] ^= 1'b1;
        end

        // Find the first transition after bit 0 and the clock whose scan reaches it
        first = 1;
        while (!code[first]) first++;
        restart_clock = (first - 2) / int'(LANES) - 1;
        if (restart_clock < 1) restart_clock = -1;
        else restarts++;

        o = reference(bank_value[n%2].fmt, RETRY_FORCE_SYNC, SECTOR_BITS + lead + 16);
        if (thresholds[t] > 1 && o.first != written) begin
          fail($sformatf("lead %0d: reference frames bit %0d, written at bit %0d", lead, o.first,
                         written));
        end
        $display("  lead %0d, level %0d, %s: transition at bit %0d, restart clock %0d, frame %0d",
                 lead, level, negate ? "negated" : "as written", first, restart_clock, o.first);
        run_sector(SECTOR_BITS + lead + 16, RETRY_FORCE_SYNC, 1'(n % 2), 1'b1, -1, -1, 1'b0,
                   GATE_LATENCY, negate, restart_clock);
        idle(12);
      end
    end
    if (restarts == 0) fail("no sector had a restart clock");
    $display("%0d sectors with a restart clock", restarts);
  endtask

  task automatic sector_random(int count);
    $display("random sectors: %0d", count);
    for (int n = 0; n < count; n++) begin
      int lead, pre, bits, gap, flips;
      lead = int'($urandom_range(0, 12));
      pre  = PREAMBLE_BITS - int'($urandom_range(0, 10)) + 5;
      build_sector(lead, pre, 0, SECTOR_BITS + 128);
      if ($urandom_range(0, 3) == 0) begin
        int start;
        start = int'($urandom_range(0, SECTOR_BITS - 200));
        for (int i = 0; i < 160; i++) erase[start+i] = 1'b1;
      end
      flips = int'($urandom_range(0, 30));
      for (int i = 0; i < flips; i++) begin
        int where;
        where = int'($urandom_range(0, SECTOR_BITS));
        code[where] = !code[where];
      end
      bits = ($urandom_range(0, 7) == 0) ? int'($urandom_range(50, SECTOR_BITS)) :
          SECTOR_BITS + lead + pre - PREAMBLE_BITS + int'($urandom_range(0, 40));
      if ($urandom_range(0, 5) == 0) ignored_gate(RESULT_GATE_OVERLAP);
      run_sector(bits, ($urandom_range(0, 3) == 0) ? RETRY_FORCE_SYNC : RETRY_NORMAL,
                 1'($urandom_range(0, 1)), 1'($urandom_range(0, 5) != 0), ($urandom_range(0, 5
                 ) == 0) ? int'($urandom_range(0, 4000)) : -1, -1, 1'b0, GATE_LATENCY, 1'(
                 $urandom_range(0, 1)));
      gap = int'($urandom_range(8, 30));
      idle(gap);
    end
  endtask

  // Code-bit distance of the earlier match rule, to show what it would have done
  function automatic bit code_distance_ok(int q, logic [31:0] mark, crz_fmt_param_t p);
    int d, n;
    d = 0;
    n = 0;
    for (int i = 0; i < 32; i++) begin
      int b;
      b = q - 31 + i;
      if (b < 0 || erase[b]) continue;
      n++;
      if (code[b] != mark[31-i]) d++;
    end
    return (d <= int'(p.sync_max_distance)) && (n >= int'(p.sync_min_bits));
  endfunction

  // Invert code bits first..first+2*length-1, as one [3, 0, -3] event of length alternate NRZ
  // bits does
  function automatic void put_event(int first, int length);
    for (int i = first; i < first + 2 * length; i++) code[i] = !code[i];
  endfunction

  task automatic sector_events();
    int mark_start[2] = '{SYNC_A_OFFSET, SYNC_B_OFFSET};
    string mark_name[2] = '{"A", "B"};
    crz_fmt_param_t p;
    outcome_t o;

    set_banks(16, 16, 32, 4, 24);
    p = bank_value[0].fmt;

    // Step each event length through its start positions in each mark, every third one and the
    // last, with the other mark erased
    for (int mark = 0; mark < 2; mark++) begin
      for (int length = 3; length <= 5; length++) begin
        $display("event of %0d NRZ bits in mark %s, mark %s erased", length, mark_name[mark],
                 mark_name[1-mark]);
        for (int offset = 0; offset <= SYNC_BITS - 2 * length; offset++) begin
          int start, nominal;
          if (offset % 3 != 0 && offset != SYNC_BITS - 2 * length) continue;
          start = mark_start[mark];
          nominal = start + SYNC_BITS - 1;
          build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
          erase_span(mark_start[1-mark], mark_start[1-mark] + SYNC_BITS - 1);
          put_event(start + offset, length);

          // Check the case itself before the unit sees it
          o = reference(p, RETRY_NORMAL, SECTOR_BITS + 16);
          if (!o.framed || o.decide_bit != nominal)
            fail($sformatf("mark %s event at bit %0d: reference frames %0d at bit %0d",
                           mark_name[mark], start + offset, o.framed, o.decide_bit));
          if (code_distance_ok(nominal, mark ? SYNC_MARK_B : SYNC_MARK_A, p))
            fail($sformatf("mark %s event at bit %0d: the code-bit rule still matches",
                           mark_name[mark], start + offset));

          run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(offset % 2), 1'b1, -1, -1);
          idle(10);
        end
      end
    end

    // One event in each mark, which the code-bit rule reports as a miss
    $display("one event in each mark");
    for (int length = 3; length <= 5; length++) begin
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      put_event(SYNC_A_OFFSET + 2 * length, length);
      put_event(SYNC_B_OFFSET + 15 - length, length);
      o = reference(p, RETRY_NORMAL, SECTOR_BITS + 16);
      if (!o.framed || o.decide_bit != SYNC_A_OFFSET + SYNC_BITS - 1)
        fail($sformatf("events of %0d bits in both marks: reference frames %0d at bit %0d", length,
                       o.framed, o.decide_bit));
      if (code_distance_ok(SYNC_A_OFFSET + SYNC_BITS - 1, SYNC_MARK_A, p) ||
          code_distance_ok(SYNC_B_OFFSET + SYNC_BITS - 1, SYNC_MARK_B, p))
        fail($sformatf("events of %0d bits in both marks: the code-bit rule still matches", length));
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'(length % 2), 1'b1, -1, -1);
      idle(10);
    end

    // Two events in mark B reach the limit, and a third goes past it
    $display("two and three events in mark B, mark A erased");
    for (int events = 2; events <= 3; events++) begin
      build_sector(0, PREAMBLE_BITS, 0, SECTOR_BITS + 64);
      erase_span(SYNC_A_OFFSET, SYNC_A_OFFSET + SYNC_BITS - 1);
      for (int e = 0; e < events; e++) put_event(SYNC_B_OFFSET + 1 + 10 * e, 3);
      o = reference(p, RETRY_NORMAL, SECTOR_BITS + 16);
      if ((events == 2) != (o.framed && o.decide_bit == SYNC_B_OFFSET + SYNC_BITS - 1))
        fail($sformatf("%0d events in mark B: reference frames %0d at bit %0d", events, o.framed,
                       o.decide_bit));
      run_sector(SECTOR_BITS + 16, RETRY_NORMAL, 1'b0, 1'b1, -1, -1);
      idle(10);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("scenario=%s", scenario));
    void'($urandom(seed));
    $display("format unit test, %0d lanes, scenario %s, seed %0d", LANES, scenario, seed);

    gate.gate = 1'b0;
    gate.start = 1'b0;
    gate.ignore = 1'b0;
    gate.ignore_result = RESULT_GOOD;
    gate.tag = '0;
    gate.seq = '0;
    dec.valid = 1'b0;
    dec.x = '0;
    dec.y = '0;
    dec.erase = '0;
    dec.tag = '0;
    dec.restart = 1'b0;
    frame.ready = 1'b1;
    cfg.chan_rst = 1'b0;
    cfg.glb = '0;
    mgr.alloc_llr_slot = '0;
    if (scenario == "random") begin
      set_banks(int'($urandom_range(8, 60)), int'($urandom_range(8, 60)), int'($urandom_range(4, 40
                )), int'($urandom_range(2, 6)), int'($urandom_range(20, 28)));
    end else begin
      set_banks(16, 16, 16, 4, 24);
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (scenario)
      "window":  sector_window_sweep();
      "missed":  sector_missed();
      "erase":   sector_erasures();
      "gates":   sector_gates();
      "reset":   sector_reset();
      "mark_b":  sector_mark_b();
      "flagged": sector_flagged();
      "events":  sector_events();
      "polarity": sector_polarity();
      "restart": sector_restart();
      default:   sector_random(24);
    endcase

    idle(FRAME_DELAY + 200);
    if (expect_rec.size() != 0) fail($sformatf("%0d records missing", expect_rec.size()));
    if (expect_pulse.size() != 0) begin
      fail($sformatf(
           "%0d acq pulses missing, first %s at %0d",
           expect_pulse.size(),
           expect_pulse[0].what,
           expect_pulse[0].cycle
           ));
    end
    if (frame_expect_len.size() != 0) fail("frames missing");
    if (scenario != "reset" && releases_seen != releases_expected) begin
      fail($sformatf("%0d bank releases, expected %0d", releases_seen, releases_expected));
    end
    $display("sectors %0d, records %0d, frames %0d, errors %0d", sector_count, records_seen,
             frames_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #400ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
