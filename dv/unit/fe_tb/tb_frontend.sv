// Front-end unit testbench

module tb_frontend
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
);

  localparam int unsigned LATENCY = 3 + (LANES + 46) / LANES;
  localparam int unsigned SECTORS = 30;
  localparam int unsigned MAX_CLOCKS = 8000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned seed;
  int cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned ta_flagged;
  int unsigned dropout_flagged;
  int unsigned ta_injected;
  int unsigned ta_start_flagged;
  int unsigned offset_moves;
  int unsigned dec_starts;
  int unsigned dec_restarts;
  int unsigned saturated;

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(ADC_W)
  ) adc (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(FE_W)
  ) fe (
      .clk(clk)
  );
  logic ta_flag;
  crz_event_t events;
  logic signed [7:0] dc_offset;

  crz_frontend #(
      .LANES(LANES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .adc      (adc),
      .dec      (dec),
      .fe       (fe),
      .ta_flag  (ta_flag),
      .events   (events),
      .dc_offset(dc_offset)
  );

  // Everything the reference needs about one clock
  typedef struct {
    logic valid;
    logic flush;
    int sample[LANES];
    logic [LANES-1:0] erase;
    logic ta_start[LANES];
    crz_tag_t tag;
    crz_fe_param_t param;
    int offset;
    int contribution;
    logic contributes;
  } clock_t;

  clock_t clocks[MAX_CLOCKS];
  longint accumulator;
  logic [1:0] previous_x;
  logic previous_valid;
  logic ta_last_ref;
  logic dropout_last_ref;
  logic ta_state_active;
  int ta_remaining;
  int ta_level;
  int dropout_remaining;
  bit zone_pending;
  logic zone_bank;

  always #1 clk = ~clk;

  // Return a sample and its validity by global bit index
  function automatic int sample_of(int k);
    int n = k / int'(LANES);
    if (k < 0 || n >= cycle || !clocks[n].valid) return 0;
    return clocks[n].sample[k%int'(LANES)];
  endfunction

  function automatic bit valid_of(int k);
    int n = k / int'(LANES);
    if (k < 0 || n >= cycle) return 0;
    return clocks[n].valid;
  endfunction

  function automatic crz_fe_param_t param_of(int k);
    return clocks[k/int'(LANES)].param;
  endfunction

  // Baseline jump hit at bit k
  function automatic bit ta_hit(int k);
    int sum = 0;
    int half;
    if (!valid_of(k)) return 0;
    for (int j = 0; j < 8; j++) sum += sample_of(k - j);
    half = (sum >= 0) ? sum / 2 : -((-sum + 1) / 2);
    if (half < 0) half = -half;
    return half > int'(param_of(k).ta_threshold);
  endfunction

  // Low-envelope run hit at bit k
  function automatic bit dropout_hit(int k);
    int length = int'(param_of(k).dropout_length);
    for (int j = 0; j <= length; j++) begin
      int v = sample_of(k - j);
      if (!valid_of(k - j)) return 0;
      if (v < 0) v = -v;
      if (!(v < int'(param_of(k).dropout_threshold))) return 0;
    end
    return 1;
  endfunction

  // Widened flags of bit m
  task automatic flags_of(int m, output bit ta, output bit dropout);
    int guard = int'(param_of(m).guard_bits);
    int length = int'(param_of(m).dropout_length);
    if (guard > 16) guard = 16;
    ta = 0;
    dropout = 0;
    for (int k = m - guard; k <= m + 7 + guard; k++) if (k >= 0 && ta_hit(k)) ta = 1;
    for (int k = m - guard; k <= m + length + guard; k++) if (k >= 0 && dropout_hit(k)) dropout = 1;
  endtask

  // Conditioned sample of bit k
  function automatic int condition(int k);
    int n = k / int'(LANES);
    longint u = 4 * longint'(sample_of(k)) - longint'(clocks[n].offset);
    longint q = longint'($signed(clocks[n].param.asym_coef)) * u * u;
    longint value = u - ((q + 8192) >>> 14);
    if (value > 127 || value < -128) saturated++;
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return int'(value);
  endfunction

  // Compare this clock's outputs with the clock LATENCY back
  task automatic check_output();
    int c = cycle - int'(LATENCY);
    logic expect_valid;
    logic [LANES-1:0] expect_erase;
    logic [LANES-1:0] ta_flags;
    logic [LANES-1:0] dropout_flags;
    logic expect_ta_event;
    logic expect_dropout_event;
    if (dc_offset !== 8'(clocks[cycle].offset)) begin
      $display("ERROR cycle %0d: dc_offset %0d, expected %0d", cycle, dc_offset,
               clocks[cycle].offset);
      errors++;
    end
    if (c < 0) return;
    expect_valid = clocks[c].valid;
    for (int n = c; n < cycle; n++) if (clocks[n].flush) expect_valid = 0;
    ta_flags = '0;
    dropout_flags = '0;
    expect_erase = '0;
    if (expect_valid) begin
      for (int i = 0; i < LANES; i++) begin
        bit ta;
        bit dropout;
        flags_of(c * int'(LANES) + i, ta, dropout);
        ta_flags[i] = ta;
        dropout_flags[i] = dropout;
        expect_erase[i] = clocks[c].erase[i] | ta | dropout;
      end
    end
    expect_ta_event = |(ta_flags & ~{ta_flags[LANES-2:0], ta_last_ref});
    expect_dropout_event = |(dropout_flags & ~{dropout_flags[LANES-2:0], dropout_last_ref});
    ta_last_ref = ta_flags[LANES-1];
    dropout_last_ref = dropout_flags[LANES-1];
    for (int n = c + 1; n < cycle; n++)
      if (clocks[n].flush) begin
        ta_last_ref = 0;
        dropout_last_ref = 0;
      end
    if (fe.valid !== expect_valid || fe.erase !== expect_erase || ta_flag !== |ta_flags
        || events.ta_event !== expect_ta_event || events.dropout_event !== expect_dropout_event
        || events.redecode_refused !== 1'b0 || events.gate_overlap !== 1'b0) begin
      $display("ERROR cycle %0d: valid %b/%b erase %b/%b ta_flag %b events %b%b/%b%b", cycle,
               fe.valid, expect_valid, fe.erase, expect_erase, ta_flag, events.ta_event,
               events.dropout_event, expect_ta_event, expect_dropout_event);
      errors++;
    end
    if (!expect_valid) return;
    checked++;
    for (int i = 0; i < LANES; i++) begin
      int expect_data = condition(c * int'(LANES) + i);
      if (ta_flags[i]) ta_flagged++;
      if (dropout_flags[i]) dropout_flagged++;
      if (clocks[c].ta_start[i]) begin
        ta_injected++;
        if (ta_flags[i]) ta_start_flagged++;
      end
      if ($signed(fe.data[i]) != expect_data) begin
        $display("ERROR cycle %0d lane %0d: fe.data %0d, expected %0d", cycle, i,
                 $signed(fe.data[i]), expect_data);
        errors++;
      end
    end
    if (fe.tag !== clocks[c].tag) begin
      $display("ERROR cycle %0d: tag misaligned", cycle);
      errors++;
    end
  endtask

  // Apply the offset loop update of the dec clock two back
  task automatic advance_offset(logic flush);
    longint sum;
    if (flush) begin
      accumulator = 0;
    end else if (cycle >= 2 && clocks[cycle-2].contributes) begin
      sum = accumulator + longint'(clocks[cycle-2].contribution);
      if (sum > (longint'(1) << 27) - 1) sum = (longint'(1) << 27) - 1;
      if (sum < -(longint'(1) << 27)) sum = -(longint'(1) << 27);
      accumulator = sum;
    end
  endtask

  // Drive a random decision clock and record its loop contribution
  task automatic drive_decisions(logic flush);
    crz_zone_t zone;
    int total = 0;
    int tap_sum = 0;
    int shift;
    logic back_to_back;
    logic [LANES+1:0] bits;
    dec.valid = ($urandom_range(0, 3) != 0);
    dec.tag = '0;

    // Start a decision sector after an idle clock, and every 16th clock back to back. Mark a
    // restart clock 7 clocks after each 16th. No draw is taken here, so the stimulus of the other
    // checks stays as it was.
    back_to_back = (cycle % 16 == 0);
    dec.tag.start = dec.valid && (!previous_valid || back_to_back);
    dec.restart = dec.valid && !dec.tag.start && (cycle % 16 == 7);
    if (dec.tag.start) dec_starts++;
    if (dec.restart && !flush) dec_restarts++;
    dec.tag.bank = 1'($urandom);
    dec.tag.retry = ($urandom_range(0, 9) == 0) ? RETRY_FROZEN : RETRY_NORMAL;
    for (int i = 0; i < LANES; i++) begin
      // Draw the bit on every clock. The simulator folds a random call inside ?: into an AND in
      // plain builds but keeps the branch in coverage builds, so a conditional draw would give
      // the two builds different stimulus.
      logic draw;
      draw = 1'($urandom);
      dec.x[i] = dec.valid ? draw : 1'b0;
      dec.y[i] = EQ_W'($urandom);
      dec.erase[i] = ($urandom_range(0, 5) == 0);
    end
    cfg.glb.dc_freeze = ($urandom_range(0, 9) == 0);
    zone = cfg.bank[dec.tag.bank];
    bits = {dec.x, dec.restart ? {2{dec.x[0]}} : previous_x};
    for (int i = 0; i < LANES; i++) begin
      int level = 0;
      for (int m = 0; m < 3; m++) begin
        level += (bits[i+2-m] ? 1 : -1) * int'($signed(zone.target.g[m]));
      end
      if (!dec.erase[i] && !(dec.tag.start && i < 2)) begin
        total += int'($signed(dec.y[i])) - 16 * level;
      end
    end
    for (int j = 0; j < EQ_TAPS; j++) tap_sum += int'($signed(zone.eq.taps[j]));
    if (tap_sum < 0) total = -total;
    if (tap_sum == 0) total = 0;
    shift = int'(zone.fe.dc_shift);
    clocks[cycle].contribution = total * (1 << (17 - shift));
    clocks[cycle].contributes = dec.valid && !cfg.glb.dc_freeze && dec.tag.retry != RETRY_FROZEN;
    previous_x = (flush || !dec.valid) ? 2'b00 : {dec.x[LANES-1], dec.x[LANES-2]};
    previous_valid = dec.valid && !flush;
  endtask

  // Drive one clock of ADC samples with optional defects
  task automatic step(logic valid, logic start, logic flush, logic bank, int amplitude);
    @(negedge clk);
    if (zone_pending) apply_zone(zone_bank);
    zone_pending = 0;
    rst_n = (cycle >= 4);
    clocks[cycle].offset = int'(accumulator >>> 20);
    check_output();
    if (clocks[cycle].offset != clocks[cycle>0?cycle-1 : 0].offset) offset_moves++;
    adc.valid = valid;
    adc.tag = '0;
    adc.tag.start = start;
    adc.tag.bank = bank;
    cfg.chan_rst = flush;
    clocks[cycle].valid = valid;
    clocks[cycle].flush = flush || !rst_n;
    clocks[cycle].tag = adc.tag;
    clocks[cycle].param = cfg.bank[bank].fe;
    for (int i = 0; i < LANES; i++) begin
      int v = int'($urandom_range(0, 2 * amplitude)) - amplitude;
      clocks[cycle].ta_start[i] = 0;
      if (valid && !ta_state_active && ta_remaining == 0 && dropout_remaining == 0
          && $urandom_range(
              0, 1500
          ) == 0) begin
        ta_remaining = 40 + int'($urandom_range(0, 100));
        ta_level = 20 + int'($urandom_range(0, 12));
        ta_state_active = 1;
        clocks[cycle].ta_start[i] = 1;
      end else if (valid && ta_remaining == 0 && dropout_remaining == 0 && $urandom_range(
              0, 1500
          ) == 0) begin
        dropout_remaining = 20 + int'($urandom_range(0, 128));
      end
      if (ta_remaining > 0) begin
        v += ta_level;
        ta_remaining--;
        if (ta_remaining % 12 == 0 && ta_level > 0) ta_level -= 4;
        if (ta_remaining == 0) ta_state_active = 0;
      end
      if (dropout_remaining > 0) begin
        v = v / 8;
        dropout_remaining--;
      end
      if (v > 31) v = 31;
      if (v < -32) v = -32;
      adc.data[i] = ADC_W'(v);
      adc.erase[i] = ($urandom_range(0, 40) == 0);
      clocks[cycle].sample[i] = v;
    end
    clocks[cycle].erase = valid ? adc.erase : '0;
    drive_decisions(clocks[cycle].flush);
    advance_offset(clocks[cycle].flush);
    cycle++;
  endtask

  // Draw a zone's front-end parameters, applied with the next clock
  task automatic random_zone(logic bank);
    zone_pending = 1;
    zone_bank = bank;
  endtask

  task automatic apply_zone(logic bank);
    crz_zone_t zone = '0;
    zone.fe.dc_shift = 4'($urandom_range(3, 15));
    zone.fe.asym_coef = 8'($urandom_range(0, 80) - 40);
    zone.fe.ta_threshold = 8'($urandom_range(30, 70));
    zone.fe.dropout_threshold = 8'($urandom_range(2, 6));
    zone.fe.dropout_length = 5'($urandom_range(8, 31));
    zone.fe.guard_bits = 5'($urandom_range(0, 20));
    for (int m = 0; m < 3; m++) zone.target.g[m] = 4'($urandom_range(0, 6) - 3);
    for (int j = 0; j < EQ_TAPS; j++) zone.eq.taps[j] = EQ_TAP_W'($urandom_range(0, 200) - 100);
    cfg.bank[bank] = zone;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_frontend: LANES %0d, latency %0d, seed %0d", LANES, LATENCY, seed);
    cycle = 0;
    errors = 0;
    checked = 0;
    ta_flagged = 0;
    dropout_flagged = 0;
    ta_injected = 0;
    ta_start_flagged = 0;
    offset_moves = 0;
    dec_starts = 0;
    dec_restarts = 0;
    previous_valid = 1'b0;
    saturated = 0;
    accumulator = 0;
    previous_x = '0;
    ta_last_ref = 0;
    dropout_last_ref = 0;
    ta_state_active = 0;
    ta_remaining = 0;
    ta_level = 0;
    dropout_remaining = 0;
    adc.valid = 1'b0;
    adc.data = '0;
    adc.erase = '0;
    adc.tag = '0;
    cfg.glb = '0;
    cfg.chan_rst = 1'b0;
    zone_pending = 0;
    apply_zone(1'b0);
    apply_zone(1'b1);
    rst_n = 1'b0;
    repeat (4) step(1'b0, 1'b0, 1'b0, 1'b0, 20);

    // Sectors with asperities, dropouts, random decisions and one reset in the middle
    for (int s = 0; s < SECTORS && cycle < int'(MAX_CLOCKS) - 400; s++) begin
      logic bank;
      int   length;
      int   reset_at;
      int   amplitude;
      bank = 1'($urandom);
      length = 60 + int'($urandom_range(0, 150));
      reset_at = (s % 9 == 5) ? 5 + int'($urandom_range(0, length - 10)) : -1;
      amplitude = (s % 5 == 2) ? 32 : 20;
      step(1'b0, 1'b0, 1'b0, bank, amplitude);
      random_zone(bank);
      repeat (GATE_GAP_MIN + $urandom_range(0, 4)) step(1'b0, 1'b0, 1'b0, bank, amplitude);
      for (int n = 0; n < length; n++) begin
        step(1'b1, n == 0, reset_at >= 0 && n >= reset_at && n < reset_at + int'(CHAN_RESET_CLOCKS),
             bank, amplitude);
      end
      if (s % 10 == 9) $display("tb_frontend: %0d sectors, %0d clocks checked", s + 1, checked);
    end
    repeat (LATENCY + 4) step(1'b0, 1'b0, 1'b0, 1'b0, 20);

    $display("tb_frontend: %0d clocks compared, %0d errors", checked, errors);
    $display("tb_frontend: %0d asperity and %0d dropout flagged samples", ta_flagged,
             dropout_flagged);
    $display("tb_frontend: %0d of %0d asperity onsets flagged, %0d offset moves, %0d saturated",
             ta_start_flagged, ta_injected, offset_moves, saturated);
    $display("tb_frontend: %0d decision sector starts, %0d restart clocks", dec_starts,
             dec_restarts);
    if (errors == 0 && checked > 1000 && ta_flagged > 0 && dropout_flagged > 0
        && ta_start_flagged == ta_injected && offset_moves > 0 && dec_starts > 0
        && dec_restarts > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
