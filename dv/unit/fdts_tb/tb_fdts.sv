// FDTS unit testbench

module tb_fdts
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned SECTORS = 60;
  localparam int unsigned START_TARGETS = 6;
  localparam int unsigned START_LEADS = 33;
  localparam int unsigned START_CASES = START_TARGETS * START_LEADS * 3;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned noiseless_checked;

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(EQ_W)
  ) eq (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));

  crz_fdts #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .eq   (eq),
      .dec  (dec)
  );

  // One clock of stimulus as the testbench drove it
  typedef struct {
    logic valid;
    logic flush;
    logic [LANES-1:0][EQ_W-1:0] data;
    logic [LANES-1:0] erase;
    logic [LANES-1:0] bits;
    logic bits_known;
    crz_tag_t tag;
    logic signed [3:0] g[3];
  } stimulus_t;

  stimulus_t driven[$];
  logic [LANES-1:0] reference_x_last;
  logic reference_valid_last;
  bit reference_open;
  bit ambiguous_start;
  int unsigned ambiguous_sectors;
  int unsigned open_sectors;
  int unsigned restarts;

  // Decisions of the sector being read, for the start tests
  logic [LANES-1:0] captured[$];
  bit captured_restart[$];
  bit captured_open[$];
  bit capturing;
  bit tie_seen;
  bit level_tie_seen;
  bit zero_window_seen;
  bit flat_window_seen;
  int unsigned flat_windows;
  int unsigned level_ties;
  int unsigned zero_windows;
  int unsigned decision_ties;
  int unsigned start_cases;
  int unsigned start_noisy;
  int unsigned start_agree;
  int unsigned start_pairs;
  int unsigned open_reads;

  always #1 clk = ~clk;

  // Decide one root bit from the eight path metrics
  function automatic bit max_metric(int r0, int r1, int r2, logic signed [3:0] g[3], bit older,
                                    bit oldest, output bit tie);
    int best_one = -(1 << 30);
    int best_zero = -(1 << 30);
    int a[5];
    a[0] = oldest ? 1 : -1;
    a[1] = older ? 1 : -1;
    for (int p = 0; p < 8; p++) begin
      int r[3];
      int metric = 0;
      r = '{r0, r1, r2};
      a[2] = p[2] ? 1 : -1;
      a[3] = p[1] ? 1 : -1;
      a[4] = p[0] ? 1 : -1;
      for (int t = 0; t < 3; t++) begin
        int level = 16 * (int'(g[0]) * a[t+2] + int'(g[1]) * a[t+1] + int'(g[2]) * a[t]);
        metric -= (r[t] - level) * (r[t] - level);
      end
      if (p[2]) best_one = (metric > best_one) ? metric : best_one;
      else best_zero = (metric > best_zero) ? metric : best_zero;
    end
    tie = best_one == best_zero;
    return tie ? older : best_one > best_zero;
  endfunction

  // Choose the track level ahead of a sector from the sixteen paths over its first samples
  function automatic bit start_level(int window[LANES+2], logic signed [3:0] g[3],
                                     output bit tie, output bit flat);
    int best[2];
    int flat_metric[2];
    best = '{-(1 << 30), -(1 << 30)};
    for (int p = 0; p < 16; p++) begin
      int a[5];
      int metric = 0;
      a[0] = p[3] ? 1 : -1;
      a[1] = a[0];
      a[2] = p[2] ? 1 : -1;
      a[3] = p[1] ? 1 : -1;
      a[4] = p[0] ? 1 : -1;
      for (int t = 0; t < 3; t++) begin
        int level = 16 * (int'(g[0]) * a[t+2] + int'(g[1]) * a[t+1] + int'(g[2]) * a[t]);
        metric -= (window[t] - level) * (window[t] - level);
      end
      if (p[2:0] == (p[3] ? 3'b111 : 3'b000)) flat_metric[p[3]] = metric;
      if (metric > best[p[3]]) best[p[3]] = metric;
    end
    tie  = best[1] == best[0];
    flat = flat_metric[1] == best[1] && flat_metric[0] == best[0];
    if (!tie) return best[1] > best[0];
    foreach (window[i]) begin
      if (window[i] != 0) return window[i] > 0;
    end
    return 1'b0;
  endfunction

  // Find the first sample of a transition after a flat track, and the level it tells
  function automatic bit scan_level(int samples[2*LANES], int count, logic signed [3:0] g[3],
                                    output bit level);
    int first;
    int bound;
    first = 0;
    for (int m = 2; m >= 0; m--) if (g[m] != 0) first = int'(g[m]);
    bound = first == 0 ? 1 : 16 * (first < 0 ? -first : first);
    for (int k = 0; k < count; k++) begin
      if (samples[k] >= bound || samples[k] <= -bound) begin
        level = (samples[k] < 0) != (first < 0);
        return 1'b1;
      end
    end
    level = 1'b0;
    return 1'b0;
  endfunction

  // Compare the unit's output with the reference for the clock LATENCY back
  task automatic check_output();
    stimulus_t root;
    stimulus_t ahead;
    logic expect_valid;
    logic [LANES-1:0] expect_x;
    logic expect_restart;
    bit expect_open;
    bit older;
    bit oldest;
    if (driven.size() < LATENCY) return;
    root = driven[driven.size()-LATENCY];
    ahead = driven[driven.size()-LATENCY+1];
    expect_valid = root.valid;
    for (int k = 0; k < LATENCY; k++) begin
      if (driven[driven.size()-LATENCY+k].flush) expect_valid = 1'b0;
    end
    expect_x = '0;
    expect_restart = 1'b0;
    expect_open = 1'b0;
    if (expect_valid) begin
      int window[LANES+2];
      int samples[2*LANES];
      int scan_count;
      bit tie;
      bit open;
      bit level;
      bit found;
      for (int i = 0; i < LANES + 2; i++) begin
        if (i < LANES) window[i] = root.valid ? int'($signed(root.data[i])) : 0;
        else window[i] = ahead.valid ? int'($signed(ahead.data[i-LANES])) : 0;
      end
      for (int k = 0; k < 2 * LANES; k++) begin
        if (k < LANES) samples[k] = int'($signed(root.data[k]));
        else samples[k] = ahead.valid ? int'($signed(ahead.data[k-LANES])) : 0;
      end
      scan_count = (ahead.valid && ahead.tag.start) ? LANES : 2 * LANES;
      found = scan_level(samples, scan_count, root.g, level);
      older  = reference_valid_last ? reference_x_last[LANES-1] : 1'b0;
      oldest = reference_valid_last ? reference_x_last[LANES-2] : 1'b0;
      open = reference_open;
      if (root.tag.start) begin
        bit flat;
        older = start_level(window, root.g, tie, flat);
        oldest = older;
        zero_window_seen = 1'b1;
        foreach (window[i]) if (window[i] != 0) zero_window_seen = 1'b0;
        open = flat || zero_window_seen;
        ambiguous_start = tie && !open;
        if (tie) level_tie_seen = 1'b1;
        if (flat) flat_window_seen = 1'b1;
        if (open) open_sectors++;
        if (ambiguous_start && root.bits_known) ambiguous_sectors++;
      end
      if (open && found) begin
        older = level;
        oldest = level;
        expect_restart = !root.tag.start;
        if (expect_restart) restarts++;
      end
      expect_open = open && !found;
      for (int i = 0; i < LANES; i++) begin
        expect_x[i] = max_metric(window[i], window[i+1], window[i+2], root.g, older, oldest, tie);
        if (tie && !expect_open) tie_seen = 1'b1;
        oldest = older;
        older = expect_x[i];
      end
      if (expect_open) expect_x = '0;
      reference_open = expect_open;
      if (capturing) begin
        captured.push_back(dec.x);
        captured_restart.push_back(dec.restart);
        captured_open.push_back(expect_open);
      end
    end else if (!root.valid) begin
      for (int k = 0; k < LATENCY; k++) begin
        if (driven[driven.size()-LATENCY+k].flush) reference_open = 1'b0;
      end
    end else begin
      reference_open = 1'b0;
    end
    if (dec.valid !== expect_valid) begin
      $display("ERROR cycle %0d: dec.valid %b, expected %b", cycle, dec.valid, expect_valid);
      errors++;
    end else if (expect_valid) begin
      checked++;
      if (dec.x !== expect_x || dec.restart !== expect_restart) begin
        $display("ERROR cycle %0d: dec.x %b restart %b, expected %b restart %b (g %0d %0d %0d)",
                 cycle, dec.x, dec.restart, expect_x, expect_restart, root.g[0], root.g[1],
                 root.g[2]);
        errors++;
      end
      if (dec.y !== root.data || dec.erase !== root.erase || dec.tag !== root.tag) begin
        $display("ERROR cycle %0d: sample, erase or tag misaligned", cycle);
        errors++;
      end
      // Skip the last two bits of a sector, which look ahead into zeros, a clock of an open start,
      // which is output as 0, and a sector whose first samples tie the level test
      if (root.bits_known && !ambiguous_start && !expect_open) begin
        logic [LANES-1:0] mask;
        mask = ahead.valid ? '1 : {2'b00, {(LANES - 2) {1'b1}}};
        noiseless_checked++;
        if ((dec.x & mask) !== (root.bits & mask)) begin
          $display("ERROR cycle %0d: noiseless decisions %b, written %b", cycle, dec.x, root.bits);
          errors++;
        end
      end
    end
    if (!expect_valid && dec.valid === 1'b0 && dec.restart !== 1'b0) begin
      $display("ERROR cycle %0d: restart %b outside a sector", cycle, dec.restart);
      errors++;
    end
    reference_valid_last = expect_valid;
    reference_x_last = expect_x;
  endtask

  // Drive one clock and check the outputs of the clock before it
  task automatic step(logic valid, logic start, logic flush, logic bank,
                      logic [LANES-1:0][EQ_W-1:0] data, logic [LANES-1:0] erase,
                      logic [LANES-1:0] bits, logic bits_known);
    stimulus_t s;
    @(negedge clk);
    cycle++;
    check_output();
    eq.valid = valid;
    eq.data = data;
    eq.erase = erase;
    eq.tag = '0;
    eq.tag.start = start;
    eq.tag.bank = bank;
    eq.tag.zone = ZONE_W'(bank);
    cfg.chan_rst = flush;
    s.valid = valid;
    s.flush = flush || !rst_n;
    s.data = valid ? data : '0;
    s.erase = valid ? erase : '0;
    s.bits = bits;
    s.bits_known = bits_known;
    s.tag = eq.tag;
    for (int m = 0; m < 3; m++) s.g[m] = $signed(cfg.bank[bank].target.g[m]);
    driven.push_back(s);
    if (driven.size() > 16) void'(driven.pop_front());
  endtask

  // Pick a target whose levels fit the sample width
  task automatic random_target(logic bank, bit legal);
    crz_target_t t;
    int sum;
    do begin
      for (int m = 0; m < 3; m++) t.g[m] = 4'($urandom);
      sum = 0;
      for (int m = 0; m < 3; m++) begin
        int g = int'($signed(t.g[m]));
        sum += (g < 0) ? -g : g;
      end
    end while (legal && (sum > 7 || $signed(
        t.g[0]
    ) == 0));

    // Make a third of the legal targets DC-free, whose flat tracks read zero
    if (legal && $urandom_range(0, 2) == 0) begin
      do begin
        t.g[0] = 4'(int'($urandom_range(1, 3)) * ($urandom_range(0, 1) ? 1 : -1));
        t.g[1] = 4'(int'($urandom_range(0, 6)) - 3);
        t.g[2] = 4'(-int'($signed(t.g[0])) - int'($signed(t.g[1])));
        sum = 0;
        for (int m = 0; m < 3; m++) begin
          int g = int'($signed(t.g[m]));
          sum += (g < 0) ? -g : g;
        end
      end while (sum > 7);
    end
    cfg.bank[bank].target = t;
  endtask

  // Run one sector of the chosen kind
  task automatic run_sector(int kind, logic bank, int clocks, bit reset_inside);
    int history  [2];
    int reset_at;
    int level;
    int lead;
    int gap_at;
    level = $urandom_range(0, 1) ? 1 : -1;
    history = '{level, level};
    reset_at = reset_inside ? 2 + int'($urandom_range(0, clocks - 4)) : -1;

    // Hold the track level for up to three clocks after the gate, and drop the samples of one
    // clock near the start of some sectors
    lead = $urandom_range(0, 1) ? int'($urandom_range(0, 3 * LANES)) : 0;
    gap_at = $urandom_range(0, 3) == 0 ? int'($urandom_range(1, 4)) : -1;
    for (int n = 0; n < clocks; n++) begin
      logic [LANES-1:0][EQ_W-1:0] data;
      logic [LANES-1:0] erase;
      logic [LANES-1:0] bits;
      for (int i = 0; i < LANES; i++) begin
        int ideal;
        int noise;
        int value;
        bits[i] = (n * LANES + i < lead) ? 1'(level > 0) : 1'($urandom);
        ideal = 16 * (int'($signed(cfg.bank[bank].target.g[0])) * (bits[i] ? 1 : -1) +
                      int'($signed(cfg.bank[bank].target.g[1])) * history[1] +
                      int'($signed(cfg.bank[bank].target.g[2])) * history[0]);
        history[0] = history[1];
        history[1] = bits[i] ? 1 : -1;
        case (kind)
          0: value = int'($urandom_range(0, 255)) - 128;
          1: value = ideal;
          default: begin
            noise = int'($urandom_range(0, 48)) - 24;
            value = ideal + noise;
          end
        endcase
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        data[i]  = EQ_W'(value);
        erase[i] = ($urandom_range(0, 15) == 0);
      end
      step(n != gap_at, n == 0,
           n >= reset_at && n < reset_at + int'(CHAN_RESET_CLOCKS) && reset_at >= 0, bank, data,
           erase, bits, kind == 1 && reset_at < 0 && gap_at < 0);
    end
  endtask

  // Read one sector after a track level, gate lead bits early, and return its decisions
  task automatic read_sector(int bits[], int level, int lead, int clocks, int scale, int noise[],
                             int sign, output logic [LANES-1:0] decisions[$],
                             output bit restart[$], output bit open[$], output bit tie,
                             output bit level_tie, output bit zero_window,
                             output bit flat_window);
    int nrz[$];
    logic signed [3:0] g[3];
    for (int m = 0; m < 3; m++) g[m] = $signed(cfg.bank[0].target.g[m]);
    nrz = '{level, level};
    for (int k = 0; k < clocks * LANES; k++) nrz.push_back(k < lead ? level : bits[k-lead]);
    captured.delete();
    captured_restart.delete();
    captured_open.delete();
    tie_seen = 1'b0;
    level_tie_seen = 1'b0;
    flat_window_seen = 1'b0;
    zero_window_seen = 1'b0;
    capturing = 1'b1;
    for (int n = 0; n < clocks; n++) begin
      logic [LANES-1:0][EQ_W-1:0] data;
      for (int i = 0; i < LANES; i++) begin
        int k;
        int value;
        k = n * LANES + i + 2;
        value = 0;
        for (int m = 0; m < 3; m++) value += scale * int'(g[m]) * (nrz[k-m] ? 1 : -1);
        data[i] = EQ_W'(value + sign * noise[n*LANES+i]);
      end
      step(1'b1, n == 0, 1'b0, 1'b0, data, '0, '0, 1'b0);
    end
    repeat (GATE_GAP_MIN + LATENCY) step(1'b0, 1'b0, 1'b0, 1'b0, '0, '0, '0, 1'b0);
    capturing = 1'b0;
    decisions = captured;
    restart = captured_restart;
    open = captured_open;
    tie = tie_seen;
    level_tie = level_tie_seen;
    zero_window = zero_window_seen;
    flat_window = flat_window_seen;
  endtask

  // Read sectors after either track level in either polarity, with the first transition 0 to 33
  // bits after the gate, and compare them
  task automatic run_start_reads(int first, int cases);
    int taps[START_TARGETS][3];
    taps = '{'{1, 2, 1}, '{3, 0, -3}, '{2, 1, -3}, '{1, 0, -1}, '{2, 3, 1}, '{3, 2, -2}};
    for (int c = first; c < first + cases; c++) begin
      int bits[];
      int noise[];
      int lead;
      int length;
      int clocks;
      int kind;
      logic [LANES-1:0] decisions[4][$];
      bit restart[4][$];
      bit open[4][$];
      bit tie[4];
      bit level_tie[4];
      bit zero_window[4];
      bit flat_window[4];
      int polarity[4];
      int level[4];
      for (int m = 0; m < 3; m++) cfg.bank[0].target.g[m] = 4'(taps[c%START_TARGETS][m]);
      lead = (c / START_TARGETS) % START_LEADS;
      kind = c / (START_TARGETS * START_LEADS);
      clocks = (lead + LANES - 1) / LANES + 4 + int'($urandom_range(0, 6));
      length = clocks * LANES - lead;
      bits = new[length];
      noise = new[clocks * LANES];

      // Draw a preamble of two periods, then random data, and noise for the noisy reads. The
      // third kind reads small random samples alone, which often tie the level test.
      for (int k = 0; k < length; k++) begin
        bits[k] = k < 8 ? ((k + 1) / 2) % 2 : int'($urandom_range(0, 1));
      end
      foreach (noise[k]) begin
        case (kind)
          0: noise[k] = 0;
          1: noise[k] = int'($urandom_range(0, 30)) - 15;
          default: noise[k] = int'($urandom_range(0, 4)) - 2;
        endcase
      end

      // Read as written after NRZ 0, negated, inverted after NRZ 0, and negated
      polarity = '{0, 1, 1, 0};
      level = '{0, 1, 0, 1};
      for (int v = 0; v < 4; v++) begin
        int nrz[];
        nrz = new[length];
        foreach (bits[k]) nrz[k] = bits[k] ^ polarity[v];
        read_sector(nrz, level[v], lead, clocks, kind == 2 ? 0 : 16, noise, polarity[v] ? -1 : 1,
                    decisions[v], restart[v], open[v], tie[v], level_tie[v], zero_window[v],
                    flat_window[v]);
      end
      start_cases++;
      check_start_reads(c, kind, lead, bits, polarity, level, decisions, restart, open, tie,
                        level_tie, zero_window, flat_window);
    end
  endtask

  // Return one tap of the bank 0 target
  function automatic int tap(int m);
    logic signed [3:0] value;
    value = cfg.bank[0].target.g[m];
    return int'(value);
  endfunction

  // Return code bit k of a read, taking the level before a restart clock from its lane 0
  function automatic bit code_bit(logic [LANES-1:0] decisions[$], bit restart[$], int k);
    bit previous;
    if (k % LANES == 0 && restart[k/LANES]) previous = decisions[k/LANES][0];
    else previous = decisions[(k-1)/LANES][(k-1)%LANES];
    return decisions[k/LANES][k%LANES] ^ previous;
  endfunction

  // Check the four reads of one sector
  task automatic check_start_reads(int c, int kind, int lead, int bits[], int polarity[4],
                                   int level[4], logic [LANES-1:0] decisions[4][$],
                                   bit restart[4][$], bit open[4][$], bit tie[4],
                                   bit level_tie[4], bit zero_window[4], bit flat_window[4]);
    int bit_count;
    bit agree;
    bit_count = lead + bits.size();
    for (int v = 0; v < 4; v++) begin
      if (decisions[v].size() * LANES != bit_count) begin
        $display("ERROR start case %0d read %0d: %0d clocks, expected %0d", c, v,
                 decisions[v].size(), bit_count / LANES);
        errors++;
        return;
      end
      if (open[v].size() > 0 && open[v][0]) open_reads++;
    end

    // Noiseless reads return the written NRZ up to the last two bits, and 0 while the start is open
    if (kind == 0) begin
      for (int v = 0; v < 4; v++) begin
        for (int k = 0; k < bit_count - 2; k++) begin
          bit written;
          bit expected;
          written = k < lead ? 1'(level[v]) : 1'(bits[k-lead] ^ polarity[v]);
          expected = open[v][k/LANES] ? 1'b0 : written;
          if (open[v][k/LANES] && written != 1'(level[v])) begin
            $display("ERROR start case %0d read %0d (g %0d %0d %0d, lead %0d): clock %0d left open over a transition",
                     c, v, tap(0), tap(1), tap(2), lead, k / LANES);
            errors++;
            break;
          end
          if (decisions[v][k/LANES][k%LANES] !== expected) begin
            $display("ERROR start case %0d read %0d (g %0d %0d %0d, lead %0d): bit %0d is %b, expected %b",
                     c, v, tap(0), tap(1), tap(2), lead, k, decisions[v][k/LANES][k%LANES],
                     expected);
            errors++;
            break;
          end
        end
      end
    end

    // A negated read gives the same restart clock, 0 while the start is open and the complement
    // after it, so every code bit is the same
    for (int v = 0; v < 4; v += 2) begin
      start_pairs++;
      if (tie[v] || tie[v+1]) decision_ties++;
      if (zero_window[v]) zero_windows++;
      if (flat_window[v]) flat_windows++;
      if (level_tie[v]) level_ties++;
      for (int n = 0; n < decisions[v].size(); n++) begin
        logic [LANES-1:0] expected;
        expected = open[v][n] ? '0 : ~decisions[v][n];
        if (decisions[v+1][n] !== expected || restart[v+1][n] !== restart[v][n] ||
            open[v+1][n] !== open[v][n]) begin
          $display("ERROR start case %0d reads %0d and %0d (g %0d %0d %0d, lead %0d): clock %0d x %b and %b, restart %b and %b",
                   c, v, v + 1, tap(0), tap(1), tap(2), lead, n, decisions[v][n],
                   decisions[v+1][n], restart[v][n], restart[v+1][n]);
          errors++;
          break;
        end
      end
      for (int k = 1; k < bit_count; k++) begin
        if (code_bit(decisions[v], restart[v], k) != code_bit(decisions[v+1], restart[v+1], k)) begin
          $display("ERROR start case %0d reads %0d and %0d: code bit %0d differs", c, v, v + 1, k);
          errors++;
          break;
        end
      end
    end

    if (kind != 1) return;

    // Count the noisy sectors whose four reads give the same code bits from the first written bit
    start_noisy++;
    agree = 1'b1;
    for (int k = lead + 1; k < bit_count; k++) begin
      bit code[4];
      for (int v = 0; v < 4; v++) code[v] = code_bit(decisions[v], restart[v], k);
      if (code[1] != code[0] || code[2] != code[0] || code[3] != code[0]) agree = 1'b0;
    end
    if (agree) start_agree++;
  endtask

  initial begin
    int kinds[3];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fdts: LANES %0d, seed %0d", LANES, seed);
    kinds = '{0, 0, 0};
    cycle = 0;
    errors = 0;
    checked = 0;
    noiseless_checked = 0;
    ambiguous_sectors = 0;
    start_cases = 0;
    start_noisy = 0;
    start_agree = 0;
    start_pairs = 0;
    open_reads = 0;
    open_sectors = 0;
    restarts = 0;
    decision_ties = 0;
    level_ties = 0;
    zero_windows = 0;
    flat_windows = 0;
    reference_open = 1'b0;
    capturing = 1'b0;
    eq.valid = 1'b0;
    eq.data = '0;
    eq.erase = '0;
    eq.tag = '0;
    cfg.glb = '0;
    cfg.chan_rst = 1'b0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    random_target(1'b0, 1'b1);
    random_target(1'b1, 1'b1);
    rst_n = 1'b0;
    repeat (4) step(1'b0, 1'b0, 1'b0, 1'b0, '0, '0, '0, 1'b0);
    rst_n = 1'b1;

    if ($test$plusargs("start_reads")) begin
      for (int part = 0; part < 3 * START_TARGETS; part++) begin
        run_start_reads(part * START_LEADS, START_LEADS);
        $display("tb_fdts: %0d sectors read four ways, %0d clocks checked", start_cases, checked);
      end
      repeat (LATENCY + 8) step(1'b0, 1'b0, 1'b0, 1'b0, '0, '0, '0, 1'b0);
      $display("tb_fdts: %0d negated pairs checked, %0d reads with an open start, %0d restarts",
               start_pairs, open_reads, restarts);
      $display("tb_fdts: pairs with a decision tie %0d, a level tie %0d, an all-zero window %0d, a flat window %0d",
               decision_ties, level_ties, zero_windows, flat_windows);
      $display("tb_fdts: %0d noisy sectors, %0d with the same code bits in all four reads",
               start_noisy, start_agree);
      $display("tb_fdts: %0d clocks compared, %0d errors", checked, errors);
      if (errors == 0 && checked > 1000 && start_cases == START_CASES &&
          start_pairs == 2 * START_CASES && restarts > 0 && decision_ties > 0 && zero_windows > 0 &&
          flat_windows > 0)
        $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // Sectors of random, noiseless and noisy samples with gaps between them
    for (int s = 0; s < SECTORS; s++) begin
      int   kind;
      logic bank;
      kind = int'($urandom_range(0, 2));
      bank = 1'($urandom);
      step(1'b0, 1'b0, 1'b0, bank, '0, '0, '0, 1'b0);
      random_target(bank, kind != 0);
      repeat (GATE_GAP_MIN + $urandom_range(
          0, 6
      )) begin
        step(1'b0, 1'b0, 1'b0, bank, '0, '0, '0, 1'b0);
      end
      kinds[kind]++;
      run_sector(kind, bank, 20 + int'($urandom_range(0, 80)), s % 7 == 3);
      if (s % 10 == 9) $display("tb_fdts: %0d sectors, %0d clocks checked", s + 1, checked);
    end
    repeat (LATENCY + 8) step(1'b0, 1'b0, 1'b0, 1'b0, '0, '0, '0, 1'b0);

    $display("tb_fdts: %0d random, %0d noiseless, %0d noisy sectors", kinds[0], kinds[1], kinds[2]);
    $display("tb_fdts: %0d clocks compared, %0d noiseless clocks, %0d errors", checked,
             noiseless_checked, errors);
    $display("tb_fdts: %0d noiseless sectors whose first samples tie the level test",
             ambiguous_sectors);
    $display("tb_fdts: %0d sectors with an open start, %0d restarts", open_sectors, restarts);
    if (errors == 0 && checked > 1000 && noiseless_checked > 100) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
