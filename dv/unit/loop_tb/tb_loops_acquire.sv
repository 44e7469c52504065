// Preamble acquisition against a sampled 2T pattern

module tb_loops_acquire
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter string BENCH = ""
);

  localparam real PI = 3.14159265358979;
  localparam int GAP = 12;
  localparam int WINDOW_CLOCKS = 32 / LANES;
  localparam int LENGTH = LANES == 8 ? 64 : 104;
  // The gate opens LEAD clocks before the preamble, as in the top-level testbench. Last preamble
  // clock, first moved phase code after a turn from the coarse sums and after the first fit
  // target, gain code moved by the gain load
  localparam int LEAD = 4;
  localparam int PREAMBLE_LAST = LEAD + (LANES == 8 ? 19 : 39);
  localparam int TURN_MOVES = LEAD + (LANES == 8 ? 7 : 15);
  localparam int PHASE_MOVES = LEAD + (LANES == 8 ? 11 : 15);
  localparam int GAIN_MOVES = LEAD + (LANES == 8 ? 12 : 29);
  localparam real NOMINAL = 9.29;
  // Noise of the reference channel at the ADC, in steps at the nominal gain
  localparam real NOISE = 1.23;
  localparam int REPEATS = 20;
  // Limits from the expected accuracy of the fit: a lock failure below 2e-3 per sector (at most
  // 2 of the 320 sectors), about 0.035 T RMS of phase error at the last preamble clock and
  // 57 ppm RMS of frequency error after the gap field
  localparam int LOCK_FAIL_LIMIT = 2;
  localparam real LOCK_LIMIT = 0.125;
  localparam real PHASE_RMS_LIMIT = 0.06;
  localparam real GAIN_MEAN_LIMIT = 0.5;
  localparam real GAIN_RMS_LIMIT = 1.0;
  localparam real PPM_MEAN_LIMIT = 60.0;
  localparam real PPM_RMS_LIMIT = 150.0;

  `include "crz_loop_bench.svh"

  // Run alone, or when +bench names this bench in a shared binary
  function automatic bit selected();
    string name;
    return BENCH == "" || ($value$plusargs("bench=%s", name) && name == BENCH);
  endfunction

  initial if (selected()) forever #1 clk = ~clk;

  // AFE state: codes of every clock, with the phase unwrapped the shorter way
  int clock;
  real unwrapped[$];
  int gains[$];
  int phases[$];
  real noise_sigma;
  int errors;
  int lock_fails;
  int exact_moves;
  int sectors;
  int dropout_at;
  int dropout_checks;
  int lifted_clocks;
  int late_checks;
  real sum_phase, sum_phase2, sum_gain, sum_gain2, sum_ppm, sum_ppm2;

  function automatic real gaussian();
    real u1, u2;
    u1 = (real'($urandom_range(1, 1000000))) / 1000001.0;
    u2 = (real'($urandom_range(0, 1000000))) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Timing offset of adc clock m, in T, from the codes applied four clocks before
  function automatic real offset_of(int m, int start, real phase0, real ppm, int lane);
    int  code_clock;
    real bit_index;
    code_clock = m - 4 < 0 ? 0 : m - 4;
    bit_index  = real'((m - start) * LANES + lane);
    return phase0 + ppm * 1.0e-6 * bit_index + unwrapped[code_clock] / 128.0;
  endfunction

  // Bit of the sector read as a dropout, counted from the first preamble bit
  function automatic int dropout_bit(int m, int start, int lane);
    int b;
    b = (m - start - LEAD) * LANES + lane;
    return dropout_at >= 0 && b >= dropout_at && b < dropout_at + 128 ? b - dropout_at : -1;
  endfunction

  function automatic int sample_of(int m, int start, int lane, real phase0, real ppm, real gain_db);
    int code_clock;
    real scale, t, value;
    if (m - start < LEAD) return 0;
    code_clock = m - 4 < 0 ? 0 : m - 4;
    scale = NOMINAL * $pow(10.0, ((gains[code_clock] - 128) * 0.1 + gain_db) / 20.0);
    t = real'((m - start) * LANES + lane) + 0.5 + offset_of(m, start, phase0, ppm, lane);
    value = dropout_bit(m, start, lane) >= 0 ? 0.0 : scale * $cos(PI / 2.0 * t);
    if (m - start - LEAD < lifted_clocks && lane < 4) value += scale;
    if (noise_sigma > 0.0) value += noise_sigma * scale / NOMINAL * gaussian();
    value = value < 0 ? value - 0.5 : value + 0.5;
    return int'($rtoi(value)) > 31 ? 31 : int'($rtoi(value)) < -32 ? -32 : int'($rtoi(value));
  endfunction

  function automatic real wrap_bit(real value);
    real w;
    w = value - $floor(value + 0.5);
    return w;
  endfunction

  // Record this clock's codes and drive the samples of this clock and the next
  task automatic step(int start, bit valid, bit first, real phase0, real ppm, real gain_db);
    @(negedge clk);
    clock++;
    if (phases.size() > 0) begin
      int delta;
      delta = (int'(phase_code) - phases[$] + 128) % 128;
      if (delta > 64 || (delta == 64)) delta -= 128;
      unwrapped.push_back(unwrapped[$] + real'(delta));
    end else begin
      unwrapped.push_back(real'(phase_code));
    end
    phases.push_back(int'(phase_code));
    gains.push_back(int'(gain_code));
    adc.valid = valid;
    adc.tag = '0;
    adc.tag.start = first;
    for (int i = 0; i < LANES; i++) begin
      acq_flag[i]  = valid && dropout_bit(clock - 2, start, i) >= 24;
      adc.data[i]  = valid ? ADC_W'(sample_of(clock, start, i, phase0, ppm, gain_db)) : '0;
      next_data[i] = ADC_W'(sample_of(clock + 1, start, i, phase0, ppm, gain_db));
    end
  endtask

  // Acquire one sector and collect its residual errors
  task automatic acquire(real phase0, real ppm, real gain_db, bit stored);
    int  start;
    int  ideal;
    int  phase_first;
    int  gain_first;
    int  fit_first;
    real lock_offset;
    real gain_left;
    real ppm_left;

    ideal = int'($rtoi(-ppm * 1.0e-6 * LANES * 1048576.0));
    cfg.bank[0].timing.freq_default = FREQ_W'(stored ? ideal : 0);
    repeat (GAP) step(clock + 2, 0, 0, phase0, ppm, gain_db);

    start = clock + 1;
    phase_first = -1;
    gain_first = -1;
    fit_first = -1;
    for (int k = 0; k < LENGTH; k++) begin
      step(start, 1, k == 0, phase0, ppm, gain_db);
      if (fit_first < 0 && est.fit) fit_first = k;
      if (k > 1 && phase_first < 0 && phases[clock] != phases[clock-1]) phase_first = k;
      if (k > 1 && gain_first < 0 && gains[clock] != gains[clock-1]) gain_first = k;
    end

    // Judge the last preamble clock by the lock criterion
    lock_offset = 0.0;
    for (int i = 0; i < LANES; i++) begin
      real offset;
      offset = wrap_bit(offset_of(start + PREAMBLE_LAST, start, phase0, ppm, i));
      if (offset > LOCK_LIMIT || offset < -LOCK_LIMIT) lock_offset = offset;
    end
    if (lock_offset == 0.0) lock_offset = wrap_bit(offset_of(start + PREAMBLE_LAST, start, phase0,
                                                             ppm, LANES - 1));
    gain_left = (gains[start+PREAMBLE_LAST-4] - 128) * 0.1 + gain_db;
    ppm_left = (real'(freq) - real'(ideal)) / (LANES * 1048576.0) * 1.0e6;
    if (lock_offset > LOCK_LIMIT || lock_offset < -LOCK_LIMIT || gain_left > 1.0 || gain_left < -1.0)
      begin
      lock_fails++;
      $display("acquire: lock missed at %0.0f ppm, %0.0f dB: phase %0.3f T, gain %0.2f dB", ppm,
               gain_db, lock_offset, gain_left);
    end
    sectors++;
    sum_phase += lock_offset;
    sum_phase2 += lock_offset * lock_offset;
    sum_gain += gain_left;
    sum_gain2 += gain_left * gain_left;
    sum_ppm += ppm_left;
    sum_ppm2 += ppm_left * ppm_left;

    // The corrections move the codes exactly when the timeline says
    if (!stored && phase_first >= 0 && phase_first < TURN_MOVES) begin
      $display("ERROR: first phase move at %0d, expected %0d or %0d", phase_first, TURN_MOVES,
               PHASE_MOVES);
      errors++;
    end
    if (stored || phase_first == TURN_MOVES || phase_first == PHASE_MOVES) exact_moves++;
    // The gain load follows the first fit clock by a fixed count, wherever the window was found
    if (gain_first >= 0 && gain_first != fit_first + GAIN_MOVES - PHASE_MOVES + 1) begin
      $display("ERROR: first gain move at %0d, first fit clock %0d", gain_first, fit_first);
      errors++;
    end
  endtask

  // Read a sector whose preamble drops to zero from bit onset, with the flags raised only from
  // the 25th low sample. The coarse window must hold no dropout sample, and at 4 lanes the
  // average of the later windows must not pull the gain load up.
  task automatic acquire_dropout(real phase0, int onset);
    int  start;
    int  fit_first;
    int  coarse_end;
    int  first_bit;
    int  last_bit;
    real gain_left;

    cfg.bank[0].timing.freq_default = '0;
    repeat (GAP) step(clock + 2, 0, 0, phase0, 0.0, 0.0);
    dropout_at = onset;
    start = clock + 1;
    fit_first = -1;
    for (int k = 0; k < LENGTH; k++) begin
      step(start, 1, k == 0, phase0, 0.0, 0.0);
      if (fit_first < 0 && est.fit) fit_first = k;
    end
    dropout_at = -1;

    // Find the coarse window from the first fit clock, a1 + 7, and its bits from the preamble
    coarse_end = fit_first - 7;
    first_bit = (coarse_end - WINDOW_CLOCKS + 1 - LEAD) * LANES;
    last_bit = (coarse_end + 1 - LEAD) * LANES - 1;
    gain_left = (gains[start+PREAMBLE_LAST-4] - 128) * 0.1;
    $display("acquire: dropout from preamble bit %0d: coarse window on bits %0d to %0d, gain %0.2f dB",
             onset, first_bit, last_bit, gain_left);
    if (fit_first < 0 || (last_bit >= onset && first_bit < onset + 128)) begin
      $display("ERROR: coarse window holds dropout samples");
      errors++;
    end
    if (onset >= 32 && (gain_left > 1.0 || gain_left < -1.0)) begin
      $display("ERROR: gain load moved by the dropout");
      errors++;
    end
    dropout_checks++;
  endtask

  // Read a sector whose first preamble clocks each hold a group lifted out of the 2T shape, so
  // that the coarse window comes 2 clocks late at 8 lanes and 4 at 4 lanes. The gain load must
  // still reach the last preamble clock.
  task automatic acquire_late(real phase0, real gain_db);
    int  start;
    int  fit_first;
    int  coarse_end;
    real gain_left;

    cfg.bank[0].timing.freq_default = '0;
    repeat (GAP) step(clock + 2, 0, 0, phase0, 0.0, gain_db);
    lifted_clocks = LANES == 8 ? 2 : 4;
    start = clock + 1;
    fit_first = -1;
    for (int k = 0; k < LENGTH; k++) begin
      step(start, 1, k == 0, phase0, 0.0, gain_db);
      if (fit_first < 0 && est.fit) fit_first = k;
    end
    lifted_clocks = 0;

    // Find the coarse window from the first fit clock, a1 + 7
    coarse_end = fit_first - 7;
    gain_left = (gains[start+PREAMBLE_LAST-4] - 128) * 0.1 + gain_db;
    $display("acquire: late window at %0.0f dB: coarse window ends in clock %0d, gain %0.2f dB",
             gain_db, coarse_end, gain_left);
    if (fit_first < 0 || coarse_end != LEAD + WINDOW_CLOCKS - 1 + (LANES == 8 ? 2 : 4)) begin
      $display("ERROR: coarse window not moved by the lifted groups");
      errors++;
    end
    if (gain_left > 1.0 || gain_left < -1.0) begin
      $display("ERROR: gain load after the last preamble clock");
      errors++;
    end
    late_checks++;
  endtask

  initial begin
    real ppms[5] = '{-1000.0, -500.0, 0.0, 500.0, 1000.0};
    real gains_db[3] = '{-6.0, 0.0, 6.0};
    int onsets[4] = '{29, 30, 40, 48};
    int points;

    if (!selected()) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_loops_acquire: LANES %0d, seed %0d, %0d sectors per point, noise %0.2f LSB",
             LANES, seed, REPEATS, NOISE);
    clock = -1;
    errors = 0;
    lock_fails = 0;
    exact_moves = 0;
    sectors = 0;
    dropout_at = -1;
    dropout_checks = 0;
    lifted_clocks = 0;
    late_checks = 0;
    points = 0;
    noise_sigma = NOISE;
    rst_n = 1'b0;
    next_bank = 1'b0;
    next_retry = RETRY_NORMAL;
    cfg.chan_rst = 1'b0;
    cfg.glb = '0;
    cfg.bank[0] = '0;
    cfg.bank[0].gain.gain_default = GAIN_CODE_NOMINAL;
    cfg.bank[0].gain.acq_level = 13'd3822;
    cfg.bank[0].gain.acq_ripple = 3'd0;
    cfg.bank[0].gain.acq_shift = 4'd4;
    cfg.bank[0].gain.trk_shift = 4'd8;
    cfg.bank[0].timing.kp_acq_shift = 4'd0;
    cfg.bank[0].timing.ki_acq_shift = 4'd4;
    cfg.bank[0].timing.kp_trk_shift = 4'd1;
    cfg.bank[0].timing.ki_trk_shift = 4'd5;
    cfg.bank[1] = cfg.bank[0];
    adc.valid = 1'b0;
    adc.tag = '0;
    adc.erase = '0;
    adc.data = '0;
    next_data = '0;
    acq_flag = '0;
    dec.valid = 1'b0;
    dec.x = '0;
    dec.y = '0;
    dec.erase = '0;
    dec.tag = '0;
    dec.restart = 1'b0;
    acq.preamble = 1'b0;
    acq.sync = 1'b0;
    acq.sector_end = 1'b0;
    repeat (4) step(0, 0, 0, 0.0, 0.0, 0.0);
    rst_n = 1'b1;

    // Sweep frequency offset and gain error, with random initial phases
    foreach (ppms[f])
    foreach (gains_db[g]) begin
      real phase_mean, phase_rms, gain_mean, gain_rms, ppm_mean, ppm_rms;
      sum_phase = 0.0;
      sum_phase2 = 0.0;
      sum_gain = 0.0;
      sum_gain2 = 0.0;
      sum_ppm = 0.0;
      sum_ppm2 = 0.0;
      for (int r = 0; r < REPEATS; r++)
      acquire(real'($urandom_range(0, 1000)) / 1000.0 - 0.5, ppms[f], gains_db[g], 1'b0);
      phase_mean = sum_phase / REPEATS;
      phase_rms = $sqrt(sum_phase2 / REPEATS);
      gain_mean = sum_gain / REPEATS;
      gain_rms = $sqrt(sum_gain2 / REPEATS);
      ppm_mean = sum_ppm / REPEATS;
      ppm_rms = $sqrt(sum_ppm2 / REPEATS);
      $display(
          "acquire: %6.0f ppm, %3.0f dB: phase %6.3f mean %6.3f rms T, gain %5.2f mean %5.2f rms dB, frequency %5.0f mean %5.0f rms ppm",
          ppms[f], gains_db[g], phase_mean, phase_rms, gain_mean, gain_rms, ppm_mean, ppm_rms);
      if (phase_rms > PHASE_RMS_LIMIT || gain_mean > GAIN_MEAN_LIMIT
            || gain_mean < -GAIN_MEAN_LIMIT || gain_rms > GAIN_RMS_LIMIT
            || ppm_mean > PPM_MEAN_LIMIT || ppm_mean < -PPM_MEAN_LIMIT || ppm_rms > PPM_RMS_LIMIT)
        begin
        $display("ERROR: residual errors outside the limits");
        errors++;
      end
      points++;
    end

    // A stored frequency that matches the channel is kept by the drift measurement
    sum_ppm  = 0.0;
    sum_ppm2 = 0.0;
    for (int r = 0; r < REPEATS; r++)
    acquire(real'($urandom_range(0, 1000)) / 1000.0 - 0.5, 1000.0, 0.0, 1'b1);
    $display("acquire: stored frequency, 1000 ppm: frequency %5.0f mean %5.0f rms ppm",
             sum_ppm / REPEATS, $sqrt(sum_ppm2 / REPEATS));
    if ($sqrt(sum_ppm2 / REPEATS) > PPM_RMS_LIMIT) begin
      $display("ERROR: stored frequency disturbed");
      errors++;
    end

    // Start a dropout in the last bits of the first full window, and after it
    foreach (onsets[n])
    for (int r = 0; r < 4; r++)
    acquire_dropout(real'($urandom_range(0, 1000)) / 1000.0 - 0.5, onsets[n]);

    // Come late by the lifted groups at both gain corners
    foreach (gains_db[g])
    if (gains_db[g] != 0.0)
    for (int r = 0; r < 4; r++)
    acquire_late(real'($urandom_range(0, 1000)) / 1000.0 - 0.5, gains_db[g]);

    $display("tb_loops_acquire: %0d points, %0d lock failures in %0d sectors,", points,
             lock_fails, sectors);
    $display("tb_loops_acquire: %0d phase moves on time, %0d errors", exact_moves, errors);
    if (errors == 0 && points == 15 && dropout_checks == 16 && late_checks == 8
        && lock_fails <= LOCK_FAIL_LIMIT
        && exact_moves >= sectors * 9 / 10)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
