// Equalizer adaptation testbench

module tb_eq_lms
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter string BENCH = ""
);

  localparam int FILTER_LATENCY = 4;
  localparam int ALIGN = 8;
  localparam int UPDATE_DELAY = 8;
  localparam int SKIP_CLOCKS = 160 / LANES;
  localparam int RANDOM_SECTORS = 48;
  localparam int CONVERGE_BITS = 24576;
  localparam int MEASURE_FIRST = 20480;
  localparam longint ACC_MAX = (longint'(1) <<< 23) - 1;
  localparam longint ACC_MIN = -(longint'(1) <<< 23);
  localparam real MSE_LIMIT = 12.5;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned seed;
  int unsigned errors;

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(FE_W)
  ) fe (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(EQ_W)
  ) eq (
      .clk(clk)
  );
  logic [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps;

  crz_equalizer #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .fe   (fe),
      .dec  (dec),
      .eq   (eq),
      .taps (taps)
  );

  // Run alone, or when +bench names this bench in a shared binary
  function automatic bit selected();
    string name;
    return BENCH == "" || ($value$plusargs("bench=%s", name) && name == BENCH);
  endfunction

  initial if (selected()) forever #1 clk = ~clk;

  // Everything driven in one clock, kept for the reference model
  typedef struct {
    logic flush;
    logic start;
    logic load;
    logic valid;
    int sample[LANES];
    logic [LANES-1:0] erase;
    logic [LANES-1:0] bits;
    crz_tag_t tag;
    logic restart;
    logic usable[LANES];
    int tap[EQ_TAPS];
  } clock_t;

  // One gradient step waiting for its update clock, with the constraint it must keep
  typedef struct {
    int dec_clock;
    logic live;
    longint delta[EQ_TAPS];
    int held;
    longint free_amp[EQ_TAPS];
    longint pair_amp;
    longint bound;
  } step_t;

  crz_zone_t zone_next[2];
  clock_t history[$];
  step_t pending[$];
  longint acc[EQ_TAPS];
  int count;
  int last_flush;
  logic [1:0] previous_bits;
  logic previous_ok;

  // Counters that show the random run reached its cases
  int unsigned compared;
  int unsigned adapted;
  int unsigned frozen_clocks;
  int unsigned excluded_lanes;
  int unsigned restart_clocks;
  int unsigned restart_weighted;
  int unsigned railed;
  int unsigned frozen_sectors;
  int unsigned projected;
  int unsigned amplitude_checked;

  // Convergence measurement
  bit measuring;
  int measure_from;
  int measure_to;
  int detuned_tap[EQ_TAPS];
  real adapted_energy;
  real held_energy;
  int unsigned measured;

  // Return a model tap as the 10-bit value the filter uses
  function automatic int tap_of(longint a);
    return int'(a >>> 14);
  endfunction

  // Locate bit offset o relative to lane 0 of clock k
  function automatic int clock_of(int k, int o);
    return k + ((o >= 0) ? o / int'(LANES) : -((-o + int'(LANES) - 1) / int'(LANES)));
  endfunction

  function automatic int lane_of(int k, int o);
    return o - (clock_of(k, o) - k) * int'(LANES);
  endfunction

  // Sample as the adaptation sees it from dec clock t
  function automatic int kept_sample(int k, int o);
    int c = clock_of(k, o);
    if (c < 0 || c <= last_flush || !history[c].valid) return 0;
    return history[c].sample[lane_of(k, o)];
  endfunction

  function automatic logic kept_usable(int k, int o);
    int c = clock_of(k, o);
    if (c < 0 || c <= last_flush) return 1'b0;
    return history[c].usable[lane_of(k, o)];
  endfunction

  // Filter output of lane i of clock k with the given taps, or with each sample's own taps
  function automatic int filter(int k, int i, bit own_taps, int fixed[EQ_TAPS]);
    longint total = 0;
    longint y;
    for (int j = 0; j < EQ_TAPS; j++) begin
      int c = clock_of(k, i + 3 - j);
      int sample = 0;
      int tap;
      if (c >= 0 && c < history.size() && history[c].valid) begin
        sample = history[c].sample[lane_of(k, i+3-j)];
      end
      tap = own_taps ? ((c >= 0 && c < history.size()) ? history[c].tap[j] : 0) : fixed[j];
      total += longint'(tap) * longint'(sample);
    end
    y = (total + 64) >>> 7;
    if (y > 127) y = 127;
    if (y < -128) y = -128;
    return int'(y);
  endfunction

  // Ideal level of a lane from the decisions in the dec stream
  function automatic int ideal(crz_target_t target, logic [LANES+1:0] bits, int i);
    int level = 0;
    for (int n = 0; n < TARGET_TAPS; n++) begin
      int g = int'($signed(target.g[n]));
      level += bits[i+2-n] ? g : -g;
    end
    return 16 * level;
  endfunction

  // Check the equalized samples of the clock FILTER_LATENCY back
  task automatic check_filter(int n);
    int k = n - FILTER_LATENCY;
    logic expect_valid;
    int dummy[EQ_TAPS];
    if (k < 0) return;
    expect_valid = history[k].valid;
    for (int c = k; c < n; c++) if (history[c].flush) expect_valid = 1'b0;
    if (eq.valid !== expect_valid) begin
      $display("ERROR clock %0d: eq.valid %b, expected %b", n, eq.valid, expect_valid);
      errors++;
      return;
    end
    if (!expect_valid) return;
    for (int i = 0; i < LANES; i++) begin
      int y = filter(k, i, 1'b1, dummy);
      if ($signed(eq.data[i]) != y) begin
        if (errors < 20)
          $display(
              "ERROR clock %0d lane %0d: eq.data %0d, expected %0d", n, i, $signed(eq.data[i]), y
          );
        errors++;
      end
    end
  endtask

  // Compare the live taps with the model accumulators
  task automatic check_taps(int n);
    for (int j = 0; j < EQ_TAPS; j++) begin
      logic signed [EQ_TAP_W-1:0] shown;
      shown = taps[j];
      if (int'(shown) != tap_of(acc[j])) begin
        if (errors < 20)
          $display("ERROR clock %0d: tap %0d is %0d, expected %0d", n, j, shown, tap_of(acc[j]));
        errors++;
      end
    end
    compared++;
  endtask

  // Run the reference model for clock n, after its inputs are driven
  task automatic model_clock(int n, logic eq_adapt);
    clock_t now = history[n];
    logic [LANES+1:0] bits;
    logic weight[LANES];
    int error[LANES];
    longint gradient[EQ_TAPS];
    longint pair;
    longint amp[EQ_TAPS];
    longint norm;
    longint dot;
    longint change;
    int log_norm;
    int held;
    int shift;
    crz_target_t target;
    step_t entry;
    logic apply;

    // Sector clock count and usable bits of the new samples
    if (now.start) count = 0;
    else if (now.valid && count < 63) count++;
    for (int i = 0; i < LANES; i++) begin
      history[n].usable[i] = now.valid && !now.erase[i] && count >= SKIP_CLOCKS;
    end

    // Error and lane selection of the dec clock
    target = cfg.bank[dec.tag.bank].target;
    bits   = {dec.x, dec.restart ? {2{dec.x[0]}} : previous_ok ? previous_bits : 2'b00};
    for (int i = 0; i < LANES; i++) begin
      weight[i] = dec.valid && dec.tag.retry != RETRY_FROZEN;
      for (int o = i - 6; o <= i + 3; o++) begin
        if (!kept_usable(n - ALIGN, o)) weight[i] = 1'b0;
      end
      error[i] = int'($signed(dec.y[i])) - ideal(target, bits, i);
      if (dec.valid && !weight[i]) excluded_lanes++;
      if (weight[i] && measuring && n - ALIGN >= measure_from && n - ALIGN < measure_to) begin
        int held_y = filter(n - ALIGN, i, 1'b0, detuned_tap);
        int held_error = held_y - ideal(target, bits, i);
        adapted_energy += real'(error[i] * error[i]);
        held_energy += real'(held_error * held_error);
        measured++;
      end
    end
    if (dec.restart && (weight[0] || weight[1])) restart_weighted++;
    previous_ok = dec.valid && !now.flush;
    previous_bits = {dec.x[LANES-1], dec.x[LANES-2]};

    // Gradient over every selected lane
    shift = int'(cfg.bank[dec.tag.bank].eq.lms_shift);
    for (int j = 0; j < EQ_TAPS; j++) gradient[j] = 0;
    for (int i = 0; i < LANES; i++) begin
      if (!weight[i]) continue;
      for (int j = 0; j < EQ_TAPS; j++) begin
        gradient[j] += longint'(error[i]) * longint'(kept_sample(n - ALIGN, i + 3 - j));
      end
    end

    // Held tap and amplitude vector of the zone, split into free taps and the pair
    held = int'(cfg.bank[dec.tag.bank].eq.held_tap);
    if (held < 1) held = 1;
    if (held > EQ_TAPS - 2) held = EQ_TAPS - 2;
    pair = gradient[held-1] + gradient[held+1];
    for (int j = 0; j < EQ_TAPS; j++) begin
      amp[j] = longint'($signed(cfg.bank[dec.tag.bank].eq.amp[j]));
      entry.free_amp[j] = (j >= held - 1 && j <= held + 1) ? 0 : amp[j];
    end
    entry.pair_amp = amp[held-1] + amp[held+1];

    // Project the gradient off the amplitude vector
    norm = entry.pair_amp * entry.pair_amp;
    dot = entry.pair_amp * pair;
    for (int j = 0; j < EQ_TAPS; j++) begin
      norm += 2 * entry.free_amp[j] * entry.free_amp[j];
      dot += 2 * entry.free_amp[j] * gradient[j];
    end
    if (norm == 0) norm = 1;
    log_norm = 0;
    while ((longint'(1) <<< log_norm) < norm) log_norm++;
    if (norm > 1) projected++;
    entry.dec_clock = n;
    entry.live = 1'b1;
    entry.held = held;
    entry.bound = entry.pair_amp < 0 ? -entry.pair_amp : entry.pair_amp;
    for (int j = 0; j < EQ_TAPS; j++) begin
      entry.delta[j] = (norm * gradient[j] - entry.free_amp[j] * dot) >>> (shift + log_norm);
      entry.bound += entry.free_amp[j] < 0 ? -entry.free_amp[j] : entry.free_amp[j];
    end
    entry.delta[held-1] = (norm * pair - entry.pair_amp * dot) >>> (shift + log_norm + 1);
    entry.delta[held+1] = entry.delta[held-1];
    entry.delta[held] = 0;
    pending.push_back(entry);

    // A start or reset discards every step still in flight
    if (now.flush || now.start) foreach (pending[p]) pending[p].live = 1'b0;

    // Update, load or reset the accumulators
    apply = 1'b0;
    if (pending.size() > 0 && pending[0].dec_clock == n - UPDATE_DELAY) begin
      step_t oldest = pending.pop_front();
      apply = oldest.live && eq_adapt && !now.start && !now.flush;
      if (apply) begin
        bit saturated = 1'b0;
        change = 0;
        for (int j = 0; j < EQ_TAPS; j++) begin
          longint next = acc[j] - oldest.delta[j];
          if (next > ACC_MAX) next = ACC_MAX;
          if (next < ACC_MIN) next = ACC_MIN;
          if (next == ACC_MAX || next == ACC_MIN) saturated = 1'b1;
          if ((next == ACC_MAX || next == ACC_MIN) && next != acc[j]) railed++;
          if (tap_of(next) != tap_of(acc[j])) adapted++;
          change += oldest.free_amp[j] * (next - acc[j]);
          if (j == oldest.held - 1) change += oldest.pair_amp * (next - acc[j]);
          acc[j] = next;
        end

        // The main-sample amplitude may move by rounding alone
        if (!saturated) begin
          amplitude_checked++;
          if (change != 0 && (change >= oldest.bound || -change >= oldest.bound)) begin
            if (errors < 20)
              $display("ERROR clock %0d: amplitude moved by %0d, bound %0d", n, change,
                       oldest.bound);
            errors++;
          end
        end
      end
    end
    if (!eq_adapt) frozen_clocks++;
    if (now.flush) begin
      for (int j = 0; j < EQ_TAPS; j++) acc[j] = 0;
      count = 0;
      last_flush = n;
      previous_ok = 1'b0;
    end else if (now.load) begin
      for (int j = 0; j < EQ_TAPS; j++) begin
        acc[j] = longint'($signed(cfg.bank[now.tag.bank].eq.taps[j])) <<< 14;
      end
    end
  endtask

  // Delayed copies of the equalizer output, standing in for the FDTS
  logic eq_valid_line[FILTER_LATENCY];
  logic [LANES-1:0][EQ_W-1:0] eq_data_line[FILTER_LATENCY];
  logic [LANES-1:0] eq_erase_line[FILTER_LATENCY];
  crz_tag_t eq_tag_line[FILTER_LATENCY];
  int clock_count;

  // Drive one clock, check what the design shows in it and advance the model
  task automatic step(logic valid, logic start, logic flush, logic bank, crz_retry_e retry,
                      logic eq_adapt, int sample[LANES], logic [LANES-1:0] erase,
                      logic [LANES-1:0] bits, logic restart = 1'b0);
    clock_t s;
    int n;
    @(negedge clk);
    n = clock_count;
    clock_count++;

    // Feed back the delayed equalizer output with the true bits
    dec.valid = eq_valid_line[FILTER_LATENCY-1];
    dec.y = eq_data_line[FILTER_LATENCY-1];
    dec.erase = eq_erase_line[FILTER_LATENCY-1];
    dec.tag = eq_tag_line[FILTER_LATENCY-1];
    dec.x = (n >= ALIGN) ? history[n-ALIGN].bits : '0;
    dec.restart = dec.valid && n >= ALIGN && history[n-ALIGN].restart;
    if (dec.restart) restart_clocks++;
    if (!dec.valid) begin
      dec.x = '0;
      dec.y = '0;
    end
    for (int d = FILTER_LATENCY - 1; d > 0; d--) begin
      eq_valid_line[d] = eq_valid_line[d-1];
      eq_data_line[d]  = eq_data_line[d-1];
      eq_erase_line[d] = eq_erase_line[d-1];
      eq_tag_line[d]   = eq_tag_line[d-1];
    end
    eq_valid_line[0] = eq.valid;
    eq_data_line[0] = eq.data;
    eq_erase_line[0] = eq.erase;
    eq_tag_line[0] = eq.tag;

    // Front-end inputs and controls of this clock
    cfg.bank[0] = zone_next[0];
    cfg.bank[1] = zone_next[1];
    fe.valid = valid;
    fe.tag = '0;
    fe.tag.start = start;
    fe.tag.bank = bank;
    fe.tag.retry = retry;
    for (int i = 0; i < LANES; i++) fe.data[i] = FE_W'(sample[i]);
    fe.erase = erase;
    cfg.chan_rst = flush;
    cfg.glb.eq_adapt = eq_adapt;

    // Check the outputs of this clock
    if (rst_n) check_taps(n);
    check_filter(n);

    s.flush = flush || !rst_n;
    s.start = valid && start;
    s.load = s.start && retry != RETRY_FROZEN;
    s.valid = valid;
    s.sample = sample;
    s.erase = valid ? erase : '0;
    s.bits = bits;
    s.tag = fe.tag;
    s.restart = restart;
    for (int j = 0; j < EQ_TAPS; j++) begin
      s.tap[j] = s.load ? int'($signed(cfg.bank[bank].eq.taps[j])) : tap_of(acc[j]);
    end
    history.push_back(s);
    model_clock(n, eq_adapt);
  endtask

  logic [LANES-1:0] no_erase;
  logic [LANES-1:0] no_bits;
  int zero_samples[LANES];

  task automatic idle(int clocks, logic eq_adapt);
    repeat (clocks) begin
      step(1'b0, 1'b0, 1'b0, 1'b0, RETRY_NORMAL, eq_adapt, zero_samples, no_erase, no_bits);
    end
  endtask

  // Factory taps around a main cursor of about one, or anywhere in range, with a random held
  // tap and amplitude vector
  task automatic random_zone(logic bank, bit wild, bit no_amp);
    int held_field = int'($urandom_range(0, 15));
    int held = (held_field < 1) ? 1 : (held_field > EQ_TAPS - 2) ? EQ_TAPS - 2 : held_field;
    for (int j = 0; j < EQ_TAPS; j++) begin
      int wide_tap = int'($urandom_range(0, 1023)) - 512;
      int small_tap = int'($urandom_range(0, 80)) - 40;
      int cursor_tap = 100 + int'($urandom_range(0, 60));
      int amp = int'($urandom_range(0, 255)) - 128;
      int t = wild ? wide_tap : (j == held) ? cursor_tap : small_tap;
      zone_next[bank].eq.taps[j] = EQ_TAP_W'(t);
      zone_next[bank].eq.amp[j]  = no_amp ? '0 : EQ_AMP_W'(amp);
    end
    zone_next[bank].eq.held_tap = EQ_HELD_W'(held_field);
    for (int n = 0; n < TARGET_TAPS; n++) begin
      zone_next[bank].target.g[n] = TARGET_W'(int'($urandom_range(0, 15)) - 8);
    end
    zone_next[bank].eq.lms_shift = 4'($urandom_range(0, wild ? 3 : 15));
  endtask

  // One short sector with random samples, bits, defects, freezes and controls
  task automatic random_sector(int index);
    logic bank = 1'($urandom);
    bit wild = (index % 4 == 1);
    crz_retry_e retry = (index % 5 == 3) ? RETRY_FROZEN : RETRY_NORMAL;
    int clocks = 3 * SKIP_CLOCKS + 20 + int'($urandom_range(0, 120));
    int reset_draw = SKIP_CLOCKS + int'($urandom_range(0, 20));
    int burst_draw = SKIP_CLOCKS + int'($urandom_range(0, 10));
    int reset_at = (index % 7 == 5) ? reset_draw : -1;
    int burst_at = (index % 3 == 0) ? burst_draw : -1;
    int burst_clocks = 1 + int'($urandom_range(0, 4));
    logic eq_adapt = 1'b1;
    idle(1, eq_adapt);
    random_zone(bank, wild, index % 3 == 2);
    if (retry == RETRY_FROZEN) frozen_sectors++;
    idle(GATE_GAP_MIN - 1 + int'($urandom_range(0, 3)), eq_adapt);
    for (int n = 0; n < clocks; n++) begin
      int sample[LANES];
      logic [LANES-1:0] erase;
      logic [LANES-1:0] bits;
      logic flush = reset_at >= 0 && n >= reset_at && n < reset_at + int'(CHAN_RESET_CLOCKS);
      bit toggle = $urandom_range(0, 19) == 0;
      if (toggle) eq_adapt = !eq_adapt;
      for (int i = 0; i < LANES; i++) begin
        int wide_sample = int'($urandom_range(0, 255)) - 128;
        int small_sample = int'($urandom_range(0, 100)) - 50;
        bit stray = $urandom_range(0, 63) == 0;
        sample[i] = wild ? wide_sample : small_sample;
        erase[i]  = (burst_at >= 0 && n >= burst_at && n < burst_at + burst_clocks) || stray;
      end
      bits = LANES'($urandom);

      // Close an open FDTS start 20 clocks before the end, well past the preamble skip
      step(1'b1, n == 0, flush, bank, retry, eq_adapt, sample, erase, bits, n == clocks - 20);
    end
  endtask

  // Short sector whose gradient has one sign, so the taps run into the lower rail
  task automatic saturation_sector();
    int clocks = SKIP_CLOCKS + 80;
    zone_next[1].eq.held_tap = EQ_HELD_W'(EQ_CURSOR_TAP);
    zone_next[1].eq.amp = '0;
    for (int j = 0; j < EQ_TAPS; j++)
      zone_next[1].eq.taps[j] = (j == EQ_CURSOR_TAP) ? 10'sd128 : -10'sd300;
    zone_next[1].eq.taps[EQ_CURSOR_TAP-1] = -10'sd450;
    zone_next[1].eq.taps[EQ_CURSOR_TAP+1] = -10'sd200;
    for (int n = 0; n < TARGET_TAPS; n++) zone_next[1].target.g[n] = 4'sd7;
    zone_next[1].eq.lms_shift = 4'd0;
    idle(GATE_GAP_MIN + 1, 1'b1);
    for (int n = 0; n < clocks; n++) begin
      int sample[LANES];
      for (int i = 0; i < LANES; i++) sample[i] = 96 + int'($urandom_range(0, 8));
      step(1'b1, n == 0, 1'b0, 1'b1, RETRY_NORMAL, 1'b1, sample, '0, '0);
    end
    idle(ALIGN + UPDATE_DELAY + 4, 1'b1);
    $display("tb_eq_lms: saturation sector, %0d saturations", railed);
  endtask

  // Remove the component along the amplitude vector from a detuning, since no gain loop can
  // restore the amplitude
  function automatic void keep_amplitude(int amp[EQ_TAPS], int held, ref int move[EQ_TAPS]);
    real dot = 0.0;
    real norm = 0.0;
    real k;
    int pair_amp = amp[held-1] + amp[held+1];
    for (int j = 0; j < EQ_TAPS; j++) begin
      if (j >= held - 1 && j <= held + 1) continue;
      dot += real'(amp[j] * move[j]);
      norm += real'(amp[j] * amp[j]);
    end
    dot += real'(pair_amp * move[held-1]);
    norm += real'(pair_amp * pair_amp) / 2.0;
    k = (norm > 0.0) ? dot / norm : 0.0;
    for (int j = 0; j < EQ_TAPS; j++) begin
      if (j >= held - 1 && j <= held + 1) continue;
      move[j] = int'(real'(move[j]) - real'(amp[j]) * k);
    end
    move[held-1] = int'(real'(move[held-1]) - real'(pair_amp) * k / 2.0);
    move[held+1] = move[held-1];
  endfunction

  // Long sector on a channel that equals the target one bit early, from detuned factory taps
  task automatic convergence_sector();
    int clocks = CONVERGE_BITS / int'(LANES);
    logic [2:0] recent;
    int shared;
    int move[EQ_TAPS];
    int amp[EQ_TAPS] = '{0, 0, 16, 64, 96, 64, 16, 0, 0, 0};
    shared = int'($urandom_range(0, 24)) - 12;
    for (int j = 0; j < EQ_TAPS; j++) begin
      int own = int'($urandom_range(0, 24)) - 12;
      move[j] = (j == EQ_CURSOR_TAP - 1 || j == EQ_CURSOR_TAP + 1) ? shared :
          (j == EQ_CURSOR_TAP) ? 0 : own;
    end
    keep_amplitude(amp, EQ_CURSOR_TAP, move);
    for (int j = 0; j < EQ_TAPS; j++) begin
      detuned_tap[j] = ((j == EQ_CURSOR_TAP) ? 128 : 0) + move[j];
      zone_next[0].eq.taps[j] = EQ_TAP_W'(detuned_tap[j]);
      zone_next[0].eq.amp[j]  = EQ_AMP_W'(amp[j]);
    end
    zone_next[0].eq.held_tap  = EQ_HELD_W'(EQ_CURSOR_TAP);
    zone_next[0].target.g[0]  = 4'sd1;
    zone_next[0].target.g[1]  = 4'sd2;
    zone_next[0].target.g[2]  = 4'sd1;
    zone_next[0].eq.lms_shift = 4'd1;
    idle(GATE_GAP_MIN + 2, 1'b1);
    measuring = 1'b1;
    measure_from = clock_count + MEASURE_FIRST / int'(LANES);
    measure_to = clock_count + CONVERGE_BITS / int'(LANES);
    recent = '0;
    for (int n = 0; n < clocks; n++) begin
      int sample[LANES];
      logic [LANES-1:0] bits;
      logic [LANES-1:0] decided;
      bits = LANES'($urandom);

      // Feed back each bit one position late, so the sample of bit k carries bit k+1
      for (int i = 0; i < LANES; i++) begin
        int level;
        decided[i] = recent[0];
        recent = {recent[1:0], bits[i]};
        level = (recent[0] ? 1 : -1) + 2 * (recent[1] ? 1 : -1) + (recent[2] ? 1 : -1);
        sample[i] = 16 * level + int'($urandom_range(0, 10)) - 5;
      end
      step(1'b1, n == 0, 1'b0, 1'b0, RETRY_NORMAL, 1'b1, sample, '0, decided);
      if (n % (clocks / 4) == clocks / 4 - 1) begin
        string line;
        line = $sformatf("tb_eq_lms: convergence clock %0d, taps", n + 1);
        for (int j = 0; j < EQ_TAPS; j++) line = {line, $sformatf(" %0d", tap_of(acc[j]))};
        $display("%s", line);
      end
    end
    idle(ALIGN + UPDATE_DELAY + 4, 1'b1);
    measuring = 1'b0;
  endtask

  initial begin
    real adapted_mse;
    real held_mse;

    if (!selected()) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_eq_lms: LANES %0d, seed %0d", LANES, seed);
    errors = 0;
    compared = 0;
    adapted = 0;
    frozen_clocks = 0;
    excluded_lanes = 0;
    restart_clocks = 0;
    restart_weighted = 0;
    railed = 0;
    frozen_sectors = 0;
    projected = 0;
    amplitude_checked = 0;
    measuring = 1'b0;
    adapted_energy = 0.0;
    held_energy = 0.0;
    measured = 0;
    clock_count = 0;
    count = 0;
    last_flush = -1;
    previous_bits = '0;
    previous_ok = 1'b0;
    no_erase = '0;
    no_bits = '0;
    for (int i = 0; i < LANES; i++) zero_samples[i] = 0;
    for (int j = 0; j < EQ_TAPS; j++) acc[j] = 0;
    for (int d = 0; d < FILTER_LATENCY; d++) begin
      eq_valid_line[d] = 1'b0;
      eq_data_line[d]  = '0;
      eq_erase_line[d] = '0;
      eq_tag_line[d]   = '0;
    end
    fe.valid = 1'b0;
    fe.data = '0;
    fe.erase = '0;
    fe.tag = '0;
    dec.valid = 1'b0;
    dec.x = '0;
    dec.y = '0;
    dec.erase = '0;
    dec.tag = '0;
    dec.restart = 1'b0;
    cfg.glb = '0;
    cfg.chan_rst = 1'b0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    zone_next[0] = '0;
    zone_next[1] = '0;
    rst_n = 1'b0;
    idle(4, 1'b0);
    rst_n = 1'b1;

    for (int s = 0; s < RANDOM_SECTORS; s++) begin
      random_sector(s);
      if (s % 12 == 11) begin
        $display("tb_eq_lms: %0d sectors, %0d clocks compared, %0d tap moves, %0d errors", s + 1,
                 compared, adapted, errors);
      end
    end
    idle(ALIGN + UPDATE_DELAY + 4, 1'b1);

    saturation_sector();
    $display("tb_eq_lms: convergence sector of %0d bits", CONVERGE_BITS);
    convergence_sector();
    adapted_mse = (measured > 0) ? adapted_energy / real'(measured) : 1.0e9;
    held_mse = (measured > 0) ? held_energy / real'(measured) : 0.0;
    $display(
        "tb_eq_lms: MSE over bits %0d to %0d: adapted %.3f, detuned taps held %.3f, limit %.1f",
        MEASURE_FIRST, CONVERGE_BITS - 1, adapted_mse, held_mse, MSE_LIMIT);
    if (adapted_mse >= MSE_LIMIT || adapted_mse >= held_mse) begin
      $display("ERROR convergence: MSE %.3f does not meet the limit", adapted_mse);
      errors++;
    end

    $display("tb_eq_lms: %0d clocks compared, %0d tap moves, %0d saturations", compared, adapted,
             railed);
    $display("tb_eq_lms: %0d frozen clocks, %0d excluded lanes, %0d frozen sectors, %0d errors",
             frozen_clocks, excluded_lanes, frozen_sectors, errors);
    $display("tb_eq_lms: %0d projected steps, %0d updates checked against the amplitude bound",
             projected, amplitude_checked);
    $display("tb_eq_lms: %0d restart clocks, %0d with lane 0 or 1 selected", restart_clocks,
             restart_weighted);
    if (errors == 0 && compared > 5000 && adapted > 100 && railed > 0 && frozen_clocks > 100
        && excluded_lanes > 100 && frozen_sectors > 0 && measured > 1000 && projected > 1000
        && amplitude_checked > 1000 && restart_clocks > 0 && restart_weighted > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
