// Gain and timing loop testbench

module tb_loops
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
);

  localparam int CLOCKS = LANES == 8 ? 7000 : 9000;
  localparam int WINDOW = 32 / LANES;
  localparam int GROUPS = LANES / 4;
  localparam int LAST_INDEX = LANES == 8 ? 39 : 87;
  localparam int GAIN_SPAN = LANES == 8 ? 8 : 21;
  localparam int GAIN_LEAD = LANES == 8 ? 8 : 10;
  localparam int FIT_SPAN = LANES == 8 ? 40 : 80;
  localparam int FIT_LATEST = LANES == 8 ? 47 : 95;
  localparam int FIT_MAX = LANES == 8 ? 40 : 80;
  localparam int GEAR_UPDATES = 384;
  localparam int GEAR_SECOND = 192;
  localparam longint LAMBDA = LANES == 8 ? 28 : 225;
  localparam int SYNC_CLOCKS = 32 / LANES;
  localparam int GAP_CLOCKS = 160 / LANES;
  localparam int WINDOW_SHIFT = LANES == 8 ? 2 : 3;
  localparam int DEC_DELAY = LANES == 8 ? 17 : 23;
  localparam int STEP = 2 * LANES * 8192;
  localparam int FREQUENCY_RANGE = 1536 * LANES;
  localparam int STORE_SIZE = LANES == 8 ? 8 : 16;
  localparam int STORE_LAST = LAST_INDEX - 2 * WINDOW - 1;
  localparam int REFIT_DELAY = 13;
  localparam int MARK_MERGE = LANES == 8 ? 0 : 2;
  localparam int MARK_CLEAR = LANES == 8 ? 2 : 4;
  localparam int MARK_SPAN = LANES == 8 ? 9 : 18;
  localparam real PI = 3.14159265358979;

  `include "crz_loop_bench.svh"

  // Leave the clock stopped when +bench hands the run to another bench
  initial if (!$test$plusargs("bench=")) forever #1 clk = ~clk;

  typedef struct {
    bit valid;
    bit start;
    bit bank;
    crz_retry_e retry;
  } stream_t;

  // Stimulus, one entry per clock
  bit in_rst_n[CLOCKS];
  bit in_chan_rst[CLOCKS];
  bit in_gain_freeze[CLOCKS];
  bit in_timing_freeze[CLOCKS];
  crz_zone_t in_bank[CLOCKS][2];
  stream_t in_adc[CLOCKS];
  bit in_next_bank[CLOCKS];
  crz_retry_e in_next_retry[CLOCKS];
  int in_w[CLOCKS][LANES];
  bit in_flag[CLOCKS][LANES];
  stream_t in_dec[CLOCKS];
  bit in_restart[CLOCKS];
  bit in_x[CLOCKS][LANES];
  int in_y[CLOCKS][LANES];
  bit in_erase[CLOCKS][LANES];
  bit in_sync[CLOCKS];

  // Expected outputs, one entry per clock
  int exp_gain[CLOCKS];
  int exp_phase[CLOCKS];
  int exp_freq[CLOCKS];

  // Reference statistics
  int first_loads;
  int clipped_windows;
  int railed_values;
  int group_rejects;
  int sign_rejects;
  int sign_coarse_rejects;
  int shape_rejects;
  int shape_coarse_rejects;
  int nearly_shaped_coarse;
  int inner_unclean_coarse;
  int turned_sectors;
  int direction_rejects;
  int late_weak_groups;
  int unclean_rejects;
  int frequency_loads;
  int cancels;
  int rejected_clocks;
  int gain_loads;
  int give_ups;
  int timing_updates;
  int gain_updates;
  int geared_sectors;
  int geared_updates;
  int doubled_updates;
  int tripled_updates;
  int trimmed_loads;
  int sparse_sectors;
  int restart_clocks;
  int restart_updates;
  int frozen_sectors;
  int zone_returns;
  int held_returns;
  int resets;
  int home_steps;
  int large_steps;
  int sectors;
  int bare_sectors;
  int stored_clocks;
  int replayed_clocks;
  int held_replays;
  int held_bridges;
  int long_runs;
  int bridged_clocks;
  int refit_loads;

  function automatic int clamp(longint value, longint low, longint high);
    return int'(value < low ? low : value > high ? high : value);
  endfunction

  function automatic int wrap(longint value, int bits);
    longint m;
    m = value & ((longint'(1) << bits) - 1);
    if (m >= (longint'(1) << (bits - 1))) m -= longint'(1) << bits;
    return int'(m);
  endfunction

  function automatic int floor_shift(longint value, int shift);
    return int'(value >>> shift);
  endfunction

  function automatic int signed_sample(int value);
    return clamp(value, -32, 31);
  endfunction

  // Sample as the estimator takes it, plus or minus 33 on a rail
  function automatic int tapped(int value);
    return value == 31 ? 33 : value == -32 ? -33 : value;
  endfunction

  // Build a random zone
  function automatic crz_zone_t random_zone();
    crz_zone_t zone;
    zone = '0;
    for (int m = 0; m < 3; m++) zone.target.g[m] = TARGET_W'($urandom_range(0, 15));
    zone.gain.gain_default = GAIN_CODE_W'($urandom_range(60, 200));
    zone.gain.acq_level = 13'($urandom_range(1500, 5200));
    // Take the ripple from the low level bits to keep the random stream of the later fields
    zone.gain.acq_ripple = zone.gain.acq_level[2:0];
    zone.gain.acq_shift = 4'($urandom_range(0, 10));
    zone.gain.trk_shift = 4'($urandom_range(2, 15));
    zone.timing.freq_default = FREQ_W'($urandom_range(0, 3) == 0 ? int'($urandom_range(0, 160000)) -
                                       80000 : int'($urandom_range(0, 20000)) - 10000);
    zone.timing.kp_acq_shift = 4'($urandom_range(0, 8));
    zone.timing.ki_acq_shift = 4'($urandom_range(0, 15));
    zone.timing.kp_trk_shift = 4'($urandom_range(0, 12));
    zone.timing.ki_trk_shift = 4'($urandom_range(0, 15));
    return zone;
  endfunction

  // Set flags from clock first on. The end is drawn again at every step, as the stimulus was
  // first drawn, so that every seed keeps its sectors.
  function automatic void mark_run(ref bit flags[CLOCKS], input int first, input int low,
                                   input int high);
    for (int k = first; k < first + int'($urandom_range(low, high)); k++) flags[k] = 1;
  endfunction

  // Lay out sectors with preambles, defects, overlapping decision streams, freezes and resets
  task automatic build_stimulus();
    int c;
    int n;
    for (int k = 0; k < CLOCKS; k++) begin
      in_rst_n[k] = k >= 4;
      in_chan_rst[k] = 0;
      in_gain_freeze[k] = 0;
      in_timing_freeze[k] = 0;
      in_adc[k] = '{0, 0, 0, RETRY_NORMAL};
      in_next_bank[k] = 0;
      in_next_retry[k] = RETRY_NORMAL;
      in_dec[k] = '{0, 0, 0, RETRY_NORMAL};
      in_restart[k] = 0;
      in_sync[k] = 0;
      for (int i = 0; i < LANES; i++) begin
        in_w[k][i] = int'($urandom_range(0, 4)) - 2;
        in_flag[k][i] = $urandom_range(0, 300) == 0;
        in_x[k][i] = 1'($urandom);
        in_y[k][i] = int'($urandom_range(0, 255)) - 128;
        in_erase[k][i] = 0;
      end
    end
    begin
      crz_zone_t zone0, zone1;
      zone0 = random_zone();
      zone1 = random_zone();
      for (int k = 0; k < CLOCKS; k++) begin
        in_bank[k][0] = zone0;
        in_bank[k][1] = zone1;
      end
    end

    c = 10;
    n = 0;
    while (c < CLOCKS - 400) begin
      int length;
      int restart_at;
      int lead;
      int skew;
      int preamble;
      real amplitude;
      real phase;
      real drift;
      real noise;
      real gap_phase;
      int faded;
      int lifted;
      int dropout;
      int first_window;
      bit gap;
      bit bank;
      bit sparse;
      crz_retry_e retry;

      // Change the next sector's bank during the gap
      bank = 1'(n);
      sparse = 0;
      if (n >= 2) begin
        crz_zone_t zone;
        zone = random_zone();

        // Give one sector in three long runs read through a target with zero levels
        sparse = $urandom_range(0, 2) == 0;
        if (sparse) begin
          zone.target.g[0] = TARGET_W'($urandom_range(1, 7));
          zone.target.g[1] = '0;
          zone.target.g[2] = -zone.target.g[0];
        end
        for (int k = c; k < CLOCKS; k++) in_bank[k][bank] = zone;
      end
      c += 8 + int'($urandom_range(0, 6));

      length = (LANES == 8 ? 70 : 100) + int'($urandom_range(0, 150));
      retry = $urandom_range(0, 6) == 0 ? RETRY_FROZEN : crz_retry_e'($urandom_range(0, 2));
      lead = int'($urandom_range(0, 7));
      // Start one preamble in three inside a clock
      skew = $urandom_range(0, 2) == 0 ? int'($urandom_range(1, LANES - 1)) : 0;
      preamble = $urandom_range(0, 4) == 0 ? 0 : int'($urandom_range(10, 48 / (LANES / 4)));
      if (preamble == 0) bare_sectors++;
      amplitude = 3.0 + 18.0 * real'($urandom_range(0, 1000)) / 1000.0;
      // Overload one sector in four past the ADC rail
      if ($urandom_range(0, 3) == 0) amplitude = 28.0 + 16.0 * real'($urandom_range(0, 1000)) / 1000.0;
      phase = 6.2832 * real'($urandom_range(0, 1000)) / 1000.0;
      drift = 0.004 * (real'($urandom_range(0, 2000)) / 1000.0 - 1.0);
      noise = 1.5 * real'($urandom_range(0, 1000)) / 1000.0;
      gap = $urandom_range(0, 1) == 0;
      gap_phase = phase + 1.5708 * real'($urandom_range(0, 3));
      // Turn the gap field of one 8-lane sector in four by half a period, so that its fit clocks
      // point away from their reference. The turn is not drawn, to keep the random stream.
      if (LANES == 8 && n % 4 == 2) gap_phase = phase + 3.1416;
      // Fade one early preamble group to 0.4 in one 8-lane sector in four. The draw is skipped
      // at 4 lanes, where a group is a clock, to keep that build's stimulus as it was.
      faded = LANES == 8 && $urandom_range(0, 3) == 0
          ? 4 * ((lead * LANES + skew + 3) / 4 + int'($urandom_range(1, 4))) : -8;

      // Drop 48 bits of one preamble in four to zero from one of the last 3 bits of the first
      // window that can be accepted, which may hold up to 2 erased bits. The flags rise only at
      // the 25th low sample, as the dropout hit does. The start is not drawn, to keep the random stream of the other draws.
      first_window = (lead * LANES + skew + (skew > 2 ? LANES - 1 : 0)) / LANES * LANES;
      dropout = preamble > 0 && n % 4 == 1 ? first_window + 29 + (n / 4) % 3 : -1;

      // Lift one group of the second clock of that window by the amplitude in one preamble in
      // four, so that the group loses the 2T shape between the end clocks. Its place is not drawn.
      lifted = preamble > 0 && n % 4 == 3 ? first_window + LANES + 4 * ((n / 4) % GROUPS) : -8;

      // Announce the next gate's bank and retry mode 0 to 10 clocks ahead of its start. The lead
      // is not drawn, to keep the random stream of the other draws.
      for (int k = c - (n * 7) % 11; k < CLOCKS; k++) begin
        in_next_bank[k]  = bank;
        in_next_retry[k] = retry;
      end

      for (int k = 0; k < length; k++) begin
        in_adc[c+k].valid = 1;
        in_adc[c+k].start = k == 0;
        in_adc[c+k].bank  = bank;
        in_adc[c+k].retry = retry;
        for (int i = 0; i < LANES; i++) begin
          int  b;
          real value;
          b = k * LANES + i;
          if (b < lead * LANES + skew) value = 0.0;
          else if (b < (lead + preamble) * LANES + skew) begin
            value = amplitude * $cos(1.5708 * real'(b) + phase + drift * real'(b));
            if (b >= faded && b < faded + 4) value *= 0.4;
            if (b >= lifted && b < lifted + 4) value += amplitude;
          end
          else if (gap && k >= lead + preamble + SYNC_CLOCKS
                   && k < lead + preamble + SYNC_CLOCKS + GAP_CLOCKS)
            value = amplitude * $cos(1.5708 * real'(b) + gap_phase + drift * real'(b));
          else value = amplitude * (real'($urandom_range(0, 2000)) / 1000.0 - 1.0);
          if (dropout >= 0 && b >= dropout && b < dropout + 48) begin
            value = 0.0;
            if (b >= dropout + 24) in_flag[c+k+2][i] = 1'b1;
          end
          value += noise * (real'($urandom_range(0, 2000)) / 1000.0 - 1.0);
          in_w[c+k][i] = signed_sample(int'($rtoi(value + (value < 0 ? -0.5 : 0.5))));
        end
      end

      // Hit the preamble or the track with flags
      if ($urandom_range(0, 2) == 0) begin
        int at;
        at = c + int'($urandom_range(0, 60 / (LANES / 4)));
        for (int k = at; k < at + int'($urandom_range(1, 3)); k++)
        for (int i = 0; i < LANES; i++) in_flag[k+2][i] = $urandom_range(0, 2) == 0;
      end

      // Decisions of the same sector after the detector latency
      if (sparse) begin
        int longest, run;
        bit value;
        longest = int'($urandom_range(2, 16));
        run = 0;
        value = 0;
        sparse_sectors++;
        for (int k = 0; k < length; k++)
        for (int i = 0; i < LANES; i++) begin
          if (run == 0) begin
            value = !value;
            run = int'($urandom_range(1, longest));
          end
          in_x[c+k+DEC_DELAY][i] = value;
          run--;
        end
      end
      restart_at = LANES == 8 ? 48 + (length - 70) / 2 : 92 + (length - 100) / 2;
      for (int k = 0; k < length; k++) begin
        int t;
        t = c + k + DEC_DELAY;
        in_dec[t].valid = 1;
        in_dec[t].start = k == 0;
        in_dec[t].bank = bank;
        in_dec[t].retry = retry;

        // Close an open FDTS start late, where the decision-directed loops can already update.
        // Its place is not drawn, to keep the random stream of the other draws.
        in_restart[t] = k == restart_at;
        if (k == restart_at) restart_clocks++;
        for (int i = 0; i < LANES; i++) begin
          in_erase[t][i] = 0;
          in_y[t][i] = int'($urandom_range(0, 255)) - 128;
        end
      end
      if ($urandom_range(0, 2) == 0) begin
        int at;
        at = c + DEC_DELAY + int'($urandom_range(20, 70));
        for (int k = at; k < at + int'($urandom_range(1, 4)); k++)
        for (int i = 0; i < LANES; i++) in_erase[k][i] = $urandom_range(0, 3) == 0;
      end
      if ($urandom_range(0, 4) != 0) in_sync[c+DEC_DELAY+int'($urandom_range(20, 60))] = 1;

      // Freeze a loop for a while, or reset the channel
      if ($urandom_range(0, 8) == 0) mark_run(in_timing_freeze, c + int'($urandom_range(0, 80)), 5, 60);
      if ($urandom_range(0, 8) == 0) mark_run(in_gain_freeze, c + int'($urandom_range(0, 80)), 5, 60);
      if ($urandom_range(0, 5) == 0)
        mark_run(in_chan_rst, c + int'($urandom_range(0, length)), 1, 16);

      c += length;
      n++;
    end
  endtask

  // Reference model written from the loop specification
  int prev_x[3];
  int prev_y;
  bit prev_usable;

  function automatic int level_of(crz_zone_t zone, int bits[LANES+3], int position);
    int sum;
    sum = 0;
    for (int m = 0; m < 3; m++) begin
      int g;
      g = int'($signed(zone.target.g[m]));
      sum += bits[position-m] ? g : -g;
    end
    return sum;
  endfunction

  typedef struct {
    int si;
    int sq;
    int se;
    int sr;
  } window_t;

  // Add the I, Q, E and R terms of group g of clock k
  function automatic void add_group(ref window_t sums, input int k, input int g);
    int w0, w1, w2, w3;
    w0 = tapped(in_w[k][4*g]);
    w1 = tapped(in_w[k][4*g+1]);
    w2 = tapped(in_w[k][4*g+2]);
    w3 = tapped(in_w[k][4*g+3]);
    sums.si += w0 - w2;
    sums.sq += w3 - w1;
    sums.se += (w0 > w2 ? w0 - w2 : w2 - w0) + (w1 > w3 ? w1 - w3 : w3 - w1);
    sums.sr += (w0 + w2 < 0 ? -(w0 + w2) : w0 + w2) + (w1 + w3 < 0 ? -(w1 + w3) : w1 + w3);
  endfunction

  function automatic window_t window_sums(int last, bit trimmed = 0);
    window_t sums;
    sums = '{0, 0, 0, 0};
    for (int k = last - WINDOW + 1; k <= last; k++)
    for (int g = 0; g < GROUPS; g++)
      if (!(trimmed && k == last - WINDOW + 1 && g == 0)) add_group(sums, k, g);
    return sums;
  endfunction

  function automatic bit clock_flagged(int k);
    if (!in_adc[k].valid) return 1;
    for (int i = 0; i < LANES; i++) if (in_flag[k+2][i]) return 1;
    return 0;
  endfunction

  function automatic bit signs_agree(window_t sums);
    return 8 * ((sums.si < 0 ? -sums.si : sums.si) + (sums.sq < 0 ? -sums.sq : sums.sq)) >= 7 * sums.se;
  endfunction

  // Group g of clock k keeps the 2T shape: E at least twice R
  function automatic bit group_shaped(int k, int g);
    window_t sums;
    sums = '{0, 0, 0, 0};
    add_group(sums, k, g);
    return sums.se >= 2 * sums.sr;
  endfunction

  function automatic bit clock_shaped(int k);
    for (int g = 0; g < GROUPS; g++) if (!group_shaped(k, g)) return 0;
    return 1;
  endfunction

  // Groups of the window that lose the shape, with those of the end clocks counted twice
  function automatic int unshaped_groups(int last);
    int count;
    count = 0;
    for (int k = last - WINDOW + 1; k <= last; k++)
    for (int g = 0; g < GROUPS; g++)
      if (!group_shaped(k, g)) count += k == last || k == last - WINDOW + 1 ? 2 : 1;
    return count;
  endfunction

  // Shape test: 0 none, 1 every group, 2 every group but one between the end clocks
  function automatic bit window_accepted(int last, int start, bit sign_test = 1,
                                         int shape_test = 1);
    window_t sums;
    if (last - WINDOW + 1 < start) return 0;
    for (int k = last - WINDOW + 1; k <= last; k++) if (clock_flagged(k)) return 0;
    if (shape_test != 0 && unshaped_groups(last) > shape_test - 1) return 0;
    sums = window_sums(last);
    return sums.se >= 3 * sums.sr && sums.se >= 24 && (!sign_test || signs_agree(sums));
  endfunction

  // Eighths of a bit toward the nearer bit centre from the coarse sums, in phase units
  function automatic longint coarse_turn(window_t sums);
    int bounds[4] = '{105, 68, 39, 13};
    longint minor, major;
    int eighths;
    bit past;
    minor = sums.si < 0 ? -sums.si : sums.si;
    major = sums.sq < 0 ? -sums.sq : sums.sq;
    past = (sums.si >= 0) == (sums.sq >= 0) || sums.sq == 0 ? major > minor : major < minor;
    if (minor > major) begin
      longint swap;
      swap = minor;
      minor = major;
      major = swap;
    end
    eighths = 0;
    if (LANES == 8)
      foreach (bounds[n]) if (128 * minor <= bounds[n] * major) eighths++;
    return (past ? -eighths : eighths) * (longint'(1) << 17);
  endfunction

  // Sums of one clock
  function automatic window_t one_clock(int k);
    window_t sums;
    sums = '{0, 0, 0, 0};
    for (int g = 0; g < GROUPS; g++) add_group(sums, k, g);
    return sums;
  endfunction

  // Energy of group g of clock k
  function automatic int group_energy(int k, int g);
    int w0, w1, w2, w3;
    w0 = tapped(in_w[k][4*g]);
    w1 = tapped(in_w[k][4*g+1]);
    w2 = tapped(in_w[k][4*g+2]);
    w3 = tapped(in_w[k][4*g+3]);
    return (w0 > w2 ? w0 - w2 : w2 - w0) + (w1 > w3 ? w1 - w3 : w3 - w1);
  endfunction

  // Tables of the fit, from their formulas
  function automatic longint round_away(real value);
    return value >= 0.0 ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

  function automatic longint sine_table(int angle);
    return round_away(16384.0 * $sin(2.0 * PI * real'(angle) / 1024.0));
  endfunction

  function automatic void fit_row(int n, output longint a, output longint b, output longint cf,
                                  output longint df);
    longint count, sum_k, sum_k2, landing, det;
    real scale;
    count = WINDOW + n;
    sum_k = 0;
    sum_k2 = 0;
    for (int k = -WINDOW + 1; k <= 0; k++) begin
      sum_k += k;
      sum_k2 += k * k;
    end
    for (int k = 7; k <= n + 6; k++) begin
      sum_k += k;
      sum_k2 += k * k;
    end
    landing = n + 12;
    det = count * (sum_k2 + LAMBDA) - sum_k * sum_k;
    scale = 16777216.0;
    a = round_away(scale * real'(sum_k2 + LAMBDA - landing * sum_k) / real'(det));
    b = round_away(scale * real'(count * landing - sum_k) / real'(det));
    cf = round_away(-scale * real'(sum_k) / real'(det));
    df = round_away(scale * real'(count) / real'(det));
  endfunction

  // Vectoring CORDIC with 16-bit x and y and a 13-bit angle
  localparam int ATAN[8] = '{1024, 605, 319, 162, 81, 41, 20, 10};

  task automatic cordic(input int si, input int sq, output int angle, output int magnitude);
    int x, y, z;
    if (si >= 0) begin
      x = 8 * si;
      y = 8 * sq;
      z = 0;
    end else begin
      x = -8 * si;
      y = -8 * sq;
      z = 4096;
    end
    for (int i = 0; i < 8; i++) begin
      int nx, ny;
      if (y >= 0) begin
        nx = x + (y >>> i);
        ny = y - (x >>> i);
        z += ATAN[i];
      end else begin
        nx = x - (y >>> i);
        ny = y + (x >>> i);
        z -= ATAN[i];
      end
      x = wrap(nx, 16);
      y = wrap(ny, 16);
      z &= 8191;
    end
    angle = z;
    magnitude = x >>> 3;
  endtask

  function automatic int log_level(int magnitude);
    int e;
    int m;
    int exp_table[12];
    if (magnitude == 0) return 0;
    e = 0;
    while ((magnitude >> (e + 1)) != 0) e++;
    m = (magnitude * 64) / (1 << e) - 64;
    for (int k = 0; k < 12; k++) exp_table[k] = int'($floor(1600.0 * $log10(2.0) * k + 0.5));
    return exp_table[e] + int'($floor(1600.0 * $log10(1.0 + m / 64.0) + 0.5));
  endfunction

  // Decision-directed update and gain-window value due in a clock
  typedef struct {
    bit valid;
    int proportional;
    longint timing_error;
    int ki;
    int gain;
    bit doubled;
    bit tripled;
  } update_t;

  typedef struct {
    bit main;
    bit late;
    int window;
    bit load;
    int code;
  } pending_t;

  longint applied_seen[CLOCKS];
  update_t dd[CLOCKS+8];
  int lane_counts[16];

  longint y_at[CLOCKS];
  longint q_at[CLOCKS];
  longint qp_at[CLOCKS];
  bit fit_at[CLOCKS];
  pending_t pend[CLOCKS+16];

  function automatic longint gain_code_of(longint total);
    return longint'(clamp((total + 4) >>> 3, 0, 255));
  endfunction

  function automatic longint gain_ratio(int step);
    return round_away(16384.0 * $pow(10.0, -real'(step) / 200.0));
  endfunction

  // Reference state
  longint phase_acc, integrator, remaining, applied, accumulator;
  int gear_left, gear_seen;
  int held_code;
  bit track;
  bit sector_frozen;
  bit sector_bank;
  bit have_start;
  int start_clock;
  int state;
  int end_index;
  bit end_known;
  int adc_starts, dec_starts;
  int last_dec_start;
  int first_index, fit_end, gain_index;
  longint first_phase, first_mean, first_gain, scaled_i, scaled_q;
  int turn_at;
  longint turn_value;
  longint sector_frequency;
  longint sum_y, sum_k, y_visible, f_visible;

  // Second fit pass: the clean clocks of the sector and the sums over the accepted clocks
  longint store_phase[STORE_SIZE];
  int store_energy[STORE_SIZE];
  int store_index[STORE_SIZE];
  int store_count;
  longint coarse_energy;
  longint refit_count, refit_time, refit_square, refit_sum, refit_moment;
  int refit_at;
  bit bridge_on;
  struct {
    longint sum;
    int count;
    bit pending;
    bit late_used;
    int default_clock;
  } gain_start;

  // Put the reference in the state of a reset
  function automatic void reset_reference();
    for (int m = 0; m < 16; m++) lane_counts[m] = 0;
    phase_acc = 0;
    integrator = 0;
    remaining = 0;
    applied = 0;
    gear_left = 0;
    gear_seen = 0;
    accumulator = 128 * 4096;
    held_code = 128;
    track = 0;
    sector_frozen = 0;
    sector_bank = 0;
    have_start = 0;
    state = 0;
    end_known = 0;
    adc_starts = 0;
    dec_starts = 0;
    last_dec_start = -1;
    prev_usable = 0;
    prev_x = '{0, 0, 0};
    prev_y = 0;
  endfunction

  // Drop the acquisition in progress and every load still due after clock c
  function automatic void forget_acquisition(int c);
    for (int k = c + 1; k <= c + 8; k++) pend[k] = '{default: 0};
    gain_start = '{sum: 0, count: 0, pending: 0, late_used: 0, default_clock: -1};
    y_visible = 0;
    sum_y = 0;
    sum_k = 0;
    turn_at = -1;
    refit_at = -1;
    store_count = 0;
    bridge_on = 0;
  endfunction

  // The clock looks like the preamble on its own, its groups agree in sign, and it is not flagged
  function automatic bit clean_clock(int k);
    window_t one;
    one = one_clock(k);
    return !clock_flagged(k) && one.se >= 3 * one.sr && one.se >= 3 * GROUPS && clock_shaped(k)
        && signs_agree(one);
  endfunction

  // Phase of the channel in clock k, the angle of its own sums less the applied phase
  task automatic channel_phase(input int k, output longint phase);
    window_t one;
    int angle, magnitude;
    longint tau, code;
    one = one_clock(k);
    cordic(one.si, one.sq, angle, magnitude);
    tau = (angle % 2048) * 512 - (1 << 19);
    code = k >= 4 ? (applied_seen[k-4] >>> 13) <<< 13 : 0;
    phase = wrap(tau - code, 20);
  endtask

  // Observation of clock index j from its channel phase, within half a bit of the zone line
  function automatic longint angle_value(longint phase, int j);
    longint zone;
    zone = (sector_frequency * (2 * (j - first_index) + WINDOW - 1)) >>> 1;
    return wrap(phase - first_phase + zone, 20) >>> 6;
  endfunction

  function automatic void refit_add(longint k, longint q);
    refit_count++;
    refit_time += k;
    refit_square += k * k;
    refit_sum += q;
    refit_moment += k * q;
  endfunction

  // First index of the last run of at least two unclean clocks ahead of the coarse window, with
  // clean stretches of up to MARK_MERGE clocks inside a run, or -1, and its last unclean clock
  function automatic int last_unclean_run(output int found_last);
    int first, count, clean_run, found;
    found_last = -1;
    found = -1;
    first = -1;
    count = 0;
    clean_run = MARK_MERGE + 1;
    for (int j = 0; j <= first_index - WINDOW; j++) begin
      if (clean_clock(start_clock + j)) begin
        clean_run++;
      end else begin
        if (clean_run > MARK_MERGE) begin
          first = j;
          count = 0;
        end
        count++;
        clean_run = 0;
        if (count >= 2) begin
          found = first;
          found_last = j;
        end
      end
    end
    return found;
  endfunction

  // Replay the stored clocks before mark A, then solve for the slope through the reciprocal table
  function automatic longint refit_finish();
    longint denominator, numerator, frequency, inverse;
    int e, m, mark, mark_last, clear;
    mark = last_unclean_run(mark_last);
    clear = mark >= 0 && mark_last - mark >= MARK_SPAN ? 1 : MARK_CLEAR;
    if (clear == 1) long_runs++;
    for (int i = 0; i < store_count; i++) begin
      if (first_index + 7 + i > fit_end) break;
      if (store_index[i] > first_index - 2 * WINDOW - 1
          || (store_energy[i] << (WINDOW_SHIFT + 3)) < 5 * coarse_energy)
        continue;
      if (mark >= 0 && store_index[i] + clear > mark) begin
        held_replays++;
        continue;
      end
      refit_add(store_index[i] - first_index, angle_value(store_phase[i], store_index[i]));
      replayed_clocks++;
    end
    denominator = refit_count * (refit_square + LAMBDA) - refit_time * refit_time;
    numerator = refit_count * refit_moment - refit_time * refit_sum;
    e = 0;
    while (denominator >> (e + 1) != 0) e++;
    m = int'(((denominator << 8) >> e) - 256);
    inverse = round_away(65536.0 / real'(256 + m));
    frequency = (numerator * inverse) >>> (e + 2);
    return clamp(sector_frequency - frequency, -FREQUENCY_RANGE, FREQUENCY_RANGE);
  endfunction

  task automatic run_model();
    foreach (dd[k]) dd[k].valid = 0;
    foreach (pend[k]) pend[k] = '{default: 0};
    foreach (fit_at[k]) fit_at[k] = 0;
    reset_reference();
    forget_acquisition(-1);
    start_clock = 0;
    end_index = 0;
    first_index = 0;
    fit_end = 0;
    gain_index = 0;
    first_phase = 0;
    first_mean = 0;
    first_gain = 0;
    scaled_i = 0;
    scaled_q = 0;
    sector_frequency = 0;
    f_visible = 0;

    for (int c = 0; c < CLOCKS; c++) begin
      bit flush;
      int frequency;
      bit frozen;
      bit start;
      bit apply_timing;
      bit apply_gain;
      longint increment;
      longint next_phase, next_integrator, next_remaining, next_applied, next_accumulator;
      crz_zone_t zone;
      int gear_used;
      int ki_used;
      bit following;

      // Outputs visible in this clock
      exp_phase[c] = int'(phase_acc >> 13);
      frequency = int'(integrator >>> 8);
      exp_freq[c] = frequency;
      exp_gain[c] = int'(accumulator >> 12);
      applied_seen[c] = applied;

      // The integral term of an update is scaled one clock before it is applied
      gear_used = gear_seen;
      gear_seen = gear_left;
      following = 0;

      flush = !in_rst_n[c] || in_chan_rst[c];
      start = in_adc[c].valid && in_adc[c].start;

      // Decision-directed error of this decision clock, applied five clocks later
      if (!flush) begin
        int bits[LANES+3];
        int levels[LANES+1];
        int samples[LANES+1];
        bit first_usable;
        bit any_erase;
        bit ready;
        bit settled;
        int lane_index;
        longint timing_error, gain_error;
        int kp, ki, shift;

        zone = in_bank[c][in_dec[c].bank];
        first_usable = prev_usable && !in_dec[c].start;
        for (int m = 0; m < 3; m++)
          bits[m] = in_dec[c].start ? 0 : in_restart[c] ? int'(in_x[c][0]) : prev_x[m];
        for (int i = 0; i < LANES; i++) bits[i+3] = in_x[c][i];
        for (int j = 0; j <= LANES; j++) levels[j] = level_of(zone, bits, j + 2);
        samples[0] = first_usable ? prev_y : 0;
        if (!first_usable) levels[0] = 0;
        for (int i = 0; i < LANES; i++) samples[i+1] = in_y[c][i];
        timing_error = 0;
        gain_error = 0;
        any_erase = 0;
        for (int i = 0; i < LANES; i++) begin
          timing_error += samples[i] * levels[i+1] - samples[i+1] * levels[i];
          gain_error += samples[i+1] * levels[i+1] - 16 * levels[i+1] * levels[i+1];
          any_erase |= in_erase[c][i];
        end

        // Raise the timing error when few lanes of the last 16 clocks carry a level
        dd[c+5].doubled = 0;
        dd[c+5].tripled = 0;
        if (in_dec[c].valid) begin
          int count, window;
          count = 0;
          for (int i = 0; i < LANES; i++)
            if ((i > 0 || first_usable) && (levels[i] != 0 || levels[i+1] != 0)) count++;
          if (in_dec[c].start) for (int m = 0; m < 16; m++) lane_counts[m] = 0;
          for (int m = 15; m > 0; m--) lane_counts[m] = lane_counts[m-1];
          lane_counts[0] = count;
          window = 0;
          for (int m = 0; m < 16; m++) window += lane_counts[m];
          if (window < 6 * LANES) begin
            timing_error = clamp(3 * timing_error, -(1 << 17), (1 << 17) - 1);
            dd[c+5].tripled = 1;
          end else if (window < 8 * LANES) begin
            timing_error *= 2;
            dd[c+5].doubled = 1;
          end
        end

        lane_index = in_dec[c].start ? 0 : (last_dec_start < 0 ? 255
            : (c - last_dec_start > 255 ? 255 : c - last_dec_start));
        ready = end_known && have_start && (c - 1 - start_clock >= end_index)
            && lane_index >= end_index + 12;
        settled = ready && lane_index >= end_index + 112;
        kp = track && settled ? zone.timing.kp_trk_shift : zone.timing.kp_acq_shift;
        ki = track && settled ? zone.timing.ki_trk_shift : zone.timing.ki_acq_shift;
        shift = track && settled ? zone.gain.trk_shift : zone.gain.acq_shift;
        dd[c+5].valid = in_dec[c].valid && !any_erase && in_dec[c].retry != RETRY_FROZEN && ready;
        if (dd[c+5].valid && in_restart[c]) restart_updates++;
        dd[c+5].proportional = -floor_shift(timing_error * 8, kp);
        dd[c+5].timing_error = timing_error;
        dd[c+5].ki = ki;
        dd[c+5].gain = floor_shift(gain_error * 16, shift);
      end

      frozen = in_timing_freeze[c] || (start ? in_adc[c].retry == RETRY_FROZEN : sector_frozen);
      apply_timing = dd[c].valid && !flush && (adc_starts - dec_starts) % 8 == 0 && !start
          && !frozen;
      apply_gain = dd[c].valid && !flush && (adc_starts - dec_starts) % 8 == 0 && !start
          && !in_gain_freeze[c];

      // Phase advance
      if (apply_timing) begin
        increment = clamp(frequency + dd[c].proportional, -STEP, STEP);
        next_remaining = remaining;
      end else begin
        longint pending;

        // The turn of the coarse sums takes the place of the pending correction in its clock
        pending = c == turn_at && !start ? turn_value : remaining;
        increment = clamp(frequency + pending, -STEP, STEP);
        next_remaining = frequency + pending - increment;
      end
      next_phase = (phase_acc + increment) & 20'hFFFFF;
      next_applied = wrap(applied + increment, 26);
      next_integrator = integrator;
      next_accumulator = accumulator;

      if (apply_timing) begin
        ki_used = gear_used > GEAR_SECOND ? (dd[c].ki > 2 ? dd[c].ki - 2 : 0)
            : gear_used > 0 ? (dd[c].ki > 1 ? dd[c].ki - 1 : 0) : dd[c].ki;
        next_integrator = clamp(integrator - floor_shift(dd[c].timing_error * 128, ki_used),
                                -(1 << 23), (1 << 23) - 1);
        if (gear_used != 0) geared_updates++;
        timing_updates++;
        if (dd[c].doubled) doubled_updates++;
        if (dd[c].tripled) tripled_updates++;
      end
      if (apply_gain) begin
        next_accumulator = clamp(accumulator - dd[c].gain, 0, (1 << 20) - 1);
        gain_updates++;
      end

      // Acquisition of the current sector: the verdict on the window that ended two clocks ago
      if (!flush && !start && have_start && state != 0 && c - 2 - WINDOW + 1 >= start_clock) begin
        int last;
        int index;
        bit accept;
        bit nearly_accept;
        bit unshaped_accept;
        bit steady;
        bit balanced;
        bit clock_balanced;
        bit clocks_like;
        bit inner_like;
        bit lead_like;
        bit weak_later;
        bit candidate;
        bit coarse;
        window_t sums;
        last = c - 2;
        index = last - start_clock;
        accept = window_accepted(last, start_clock);
        nearly_accept = window_accepted(last, start_clock, 1, 2);
        unshaped_accept = window_accepted(last, start_clock, 1, 0);
        sums = window_sums(last);
        steady = 1;
        balanced = 1;
        clock_balanced = 1;
        clocks_like = 1;
        inner_like = 1;
        weak_later = 0;
        lead_like = 1;
        if (last - WINDOW >= 0) begin
          window_t lead_clock;
          lead_clock = one_clock(last - WINDOW);
          if (lead_clock.se < 3 * lead_clock.sr || lead_clock.se < 3 * GROUPS
              || !clock_shaped(last - WINDOW))
            lead_like = 0;
        end
        for (int k = last - WINDOW + 1; k <= last; k++) begin
          window_t one;
          one = one_clock(k);
          if (exp_gain[k-4] != exp_gain[last-4]) steady = 0;
          if ((one.se << (WINDOW_SHIFT + 3)) < 5 * sums.se) clock_balanced = 0;
          if (one.se < 3 * one.sr || one.se < 3 * GROUPS || !clock_shaped(k)) begin
            if (k == last || k == last - WINDOW + 1) clocks_like = 0;
            else inner_like = 0;
          end
          for (int g = 0; g < GROUPS; g++)
            if ((group_energy(k, g) << 6) < 5 * sums.se) begin
              if (k == last - WINDOW + 1) balanced = 0;
              else weak_later = 1;
            end
        end
        if (state == 1 && unshaped_accept && steady && clock_balanced && !balanced) group_rejects++;
        if (!unshaped_accept && window_accepted(last, start_clock, 0, 0)) begin
          sign_rejects++;
          if (state == 1 && steady && clock_balanced && balanced && index <= LAST_INDEX)
            sign_coarse_rejects++;
        end
        candidate = state == 1 && clock_balanced && balanced && steady && index <= LAST_INDEX
            && (clocks_like || index + FIT_SPAN <= FIT_LATEST)
            && (lead_like || index - WINDOW + FIT_SPAN <= FIT_LATEST);
        coarse = candidate && nearly_accept;
        if (!accept && unshaped_accept) begin
          shape_rejects++;
          if ((candidate && !nearly_accept) || (steady && state == 2 && index >= first_index
                                                && index + GAIN_LEAD <= first_index + GAIN_SPAN))
            shape_coarse_rejects++;
        end
        if (coarse && !accept) nearly_shaped_coarse++;
        if (coarse && index + FIT_SPAN > FIT_LATEST && !inner_like) inner_unclean_coarse++;
        if (coarse && weak_later) late_weak_groups++;
        if (state == 1 && nearly_accept && clock_balanced && balanced && steady && index <= LAST_INDEX
            && !coarse)
          unclean_rejects++;
        if (coarse) begin
          int angle, magnitude, tau, e, m;
          bit clipped;
          longint sum, norm, scale;
          cordic(sums.si, sums.sq, angle, magnitude);
          tau = (angle % 2048) * 512 - (1 << 19);
          sum = 0;
          for (int k = last - WINDOW + 1; k <= last; k++) sum += (applied_seen[k-4] >>> 13) <<< 13;
          first_index = index;
          turn_at = c + 1;
          turn_value = coarse_turn(sums);
          if (turn_value != 0) turned_sectors++;
          first_mean = wrap(sum >>> WINDOW_SHIFT, 26);
          first_gain = exp_gain[last-4];
          first_phase = wrap(longint'(tau) - first_mean, 20);
          norm = longint'(sums.si) * sums.si + longint'(sums.sq) * sums.sq;
          e = 0;
          while (norm >> (e + 1) != 0) e++;
          m = norm == 0 ? 0 : int'((norm * 64) / (longint'(1) << e)) - 64;
          scale = round_away(4194304.0 / (PI * (1.0 + real'(m) / 64.0)));
          if (e + (LANES == 8 ? 1 : 0) - 2 >= 0) begin
            scaled_i = (longint'(sums.si) * scale) >>> (e + (LANES == 8 ? 1 : 0) - 2);
            scaled_q = (longint'(sums.sq) * scale) >>> (e + (LANES == 8 ? 1 : 0) - 2);
          end else begin
            scaled_i = (longint'(sums.si) * scale) <<< (2 - e - (LANES == 8 ? 1 : 0));
            scaled_q = (longint'(sums.sq) * scale) <<< (2 - e - (LANES == 8 ? 1 : 0));
          end
          fit_end = index + FIT_SPAN > FIT_LATEST ? FIT_LATEST : index + FIT_SPAN;
          end_index = fit_end + 1;
          refit_count = 0;
          refit_time = 0;
          refit_square = 0;
          refit_sum = 0;
          refit_moment = 0;
          coarse_energy = 0;
          bridge_on = 1;
          for (int k = last - WINDOW + 1; k <= last; k++) begin
            window_t one;
            one = one_clock(k);
            refit_add(k - last, 0);
            coarse_energy += one.se;
          end
          end_known = 1;
          gain_index = index + GAIN_SPAN;
          gain_start.pending = 1;
          sum_y = 0;
          sum_k = 0;
          y_visible = 0;
          state = 2;
          first_loads++;
          clipped = 0;
          for (int k = last - WINDOW + 1; k <= last; k++)
            for (int i = 0; i < LANES; i++) clipped |= in_w[k][i] == 31 || in_w[k][i] == -32;
          if (clipped) clipped_windows++;
        end else if (state == 1 && index >= LAST_INDEX) begin
          end_index = LAST_INDEX + 3;
          end_known = 1;
          state = 3;
          gain_start.default_clock = c + 1;
          give_ups++;
        end
        if ((accept || coarse) && steady && state == 2 && index >= first_index) begin
          if (index + GAIN_LEAD <= first_index + GAIN_SPAN) pend[c+6].main = 1;
          else if (index <= fit_end) pend[c+6].late = 1;
          pend[c+6].window = last;
        end
      end

      // Take the clocks between the coarse window and the first fit clock, six clocks late, while
      // every clock from the window to MARK_CLEAR - 1 clocks past them is clean
      if (!flush && !start && have_start && bridge_on && c - 6 - start_clock > first_index
          && c - 6 - start_clock < first_index + 7 && clean_clock(c - 6)) begin
        window_t one;
        longint phase;
        bit clear;
        clear = 1;
        for (int k = start_clock + first_index + 1; k < c - 6 + MARK_CLEAR; k++)
          clear &= clean_clock(k);
        one = one_clock(c - 6);
        if (!clear && (one.se << (WINDOW_SHIFT + 3)) >= 5 * coarse_energy) held_bridges++;
        if (clear && (one.se << (WINDOW_SHIFT + 3)) >= 5 * coarse_energy) begin
          channel_phase(c - 6, phase);
          refit_add(c - 6 - start_clock - first_index, angle_value(phase, c - 6 - start_clock));
          bridged_clocks++;
        end
      end

      // Fit observation of this clock, the running sums and the estimate
      if (!flush && !start && have_start && state == 2 && c - start_clock >= first_index + 7
          && c - start_clock <= fit_end) begin
        int k, n, psi, step;
        longint prior, guess, rho, low, ratio, sine, cosine, cr, sr, ref_c, ref_s, nu, q;
        longint phase_sum, frequency_sum, ta, tb, tcf, tdf;
        bit like, toward, rejected;
        window_t one;
        k = c - start_clock - first_index;
        n = k - 6;
        prior = (sector_frequency * (2 * k + WINDOW - 1)) >>> 1;
        guess = fit_at[c-6] ? y_at[c-6] : 0;
        rho = wrap(((applied_seen[c-4] >>> 13) <<< 13) - first_mean, 22) + wrap(guess - prior, 22);
        psi = int'((rho >>> 12) & 1023);
        low = rho & 4095;
        step = clamp(exp_gain[c-4] - first_gain, -128, 127);
        ratio = gain_ratio(step);
        sine = sine_table(psi);
        cosine = sine_table((psi + 256) & 1023);
        cr = (cosine * ratio) >>> 14;
        sr = (sine * ratio) >>> 14;
        ref_c = (scaled_i * cr - scaled_q * sr) >>> 14;
        ref_s = (scaled_i * sr + scaled_q * cr) >>> 14;
        one = one_clock(c);
        nu = longint'(one.sq) * ref_c - longint'(one.si) * ref_s;
        like = one.se >= 3 * one.sr && one.se >= 3 * GROUPS && clock_shaped(c);
        toward = (ref_c < 0 ? -one.si : one.si) + (ref_s < 0 ? -one.sq : one.sq) > 0;
        rejected = !like || !toward || nu >= (3 << 17) || nu <= -(3 << 17);
        if (like && !toward && nu < (3 << 17) && nu > -(3 << 17)) direction_rejects++;
        q = rejected ? (guess >>> 6) : ((nu + guess - low) >>> 6);
        if (rejected) rejected_clocks++;
        if (!rejected && !clock_flagged(c)) refit_add(k, q);
        q_at[c] = q;
        qp_at[c] = guess >>> 6;
        fit_at[c] = 1;
        sum_y += q;
        sum_k += q * k;
        if (fit_at[c-2] && clock_flagged(c - 2)) begin
          sum_y += qp_at[c-2] - q_at[c-2];
          sum_k += (qp_at[c-2] - q_at[c-2]) * (k - 2);
          cancels++;
        end
        fit_row(n > FIT_MAX ? FIT_MAX : n, ta, tb, tcf, tdf);
        phase_sum = ta * sum_y + tb * sum_k;
        frequency_sum = tcf * sum_y + tdf * sum_k;
        y_at[c] = wrap(phase_sum >>> 18, 32);
        f_visible = wrap(frequency_sum >>> 18, 32);
      end

      // Follow the fit target, and hand the frequency over at the end of the fit
      if (!flush && !start && have_start && state == 2 && c - start_clock >= first_index + 7
          && c - start_clock <= fit_end + 1) begin
        longint prior, target;
        prior = (sector_frequency * (2 * (c + 5 - start_clock - first_index) + WINDOW - 1)) >>> 1;
        target = wrap(4096 - (first_phase + wrap(y_visible - prior, 20)), 20);
        increment = clamp(wrap(target - applied, 20), -STEP, STEP);
        next_phase = (phase_acc + increment) & 20'hFFFFF;
        next_applied = wrap(applied + increment, 26);
        next_remaining = remaining;
        next_integrator = integrator;
        following = 1;
        if (c - start_clock == fit_end + 1) begin
          next_integrator = longint'(clamp(sector_frequency - f_visible, -FREQUENCY_RANGE,
                                           FREQUENCY_RANGE)) * 256;
          next_remaining = 0;
          state = 3;
          if (!frozen) begin
            frequency_loads++;
            gear_left = GEAR_UPDATES;
            geared_sectors++;
          end
          refit_at = c + REFIT_DELAY - 1;
        end
      end

      // Hand over the frequency of the second pass in place of the fit's
      if (!flush && !start && c == refit_at) begin
        longint refit_frequency;
        refit_frequency = refit_finish();
        next_integrator = refit_frequency * 256;
        next_remaining = (refit_frequency - frequency) * (REFIT_DELAY - 1);
        if (!frozen) begin
          refit_loads++;
          gear_left = GEAR_UPDATES;
        end
      end

      if (!frozen && (increment == STEP || increment == -STEP)) large_steps++;
      if (apply_timing && !following && gear_left != 0) gear_left--;

      // Gain: the values of the windows that reached the log tables, and the loads
      if (!flush && !start && have_start) begin
        longint value;
        int last;
        int angle, magnitude;
        window_t sums;
        bit load_now;
        longint code_now;
        last = pend[c].window;
        load_now = 0;
        code_now = 0;
        if (pend[c].main || pend[c].late) begin
          int window_level;
          int ripple_index;
          longint ripple;
          bit railed;
          sums = window_sums(last);
          cordic(sums.si, sums.sq, angle, magnitude);
          window_level = log_level(magnitude);

          // Ripple term from the full window's phase, in 64 steps per bit period
          ripple_index = (((angle % 2048) * 512 - (1 << 19)) >>> 14) & 63;
          ripple = (longint'(in_bank[c][sector_bank].gain.acq_ripple)
              * round_away(64.0 * $cos(2.0 * PI * real'(ripple_index) / 64.0)) + 4) >>> 3;

          // Keep the ripple in a window with a rail sample
          railed = 0;
          for (int k = last - WINDOW + 1; k <= last; k++)
            for (int i = 0; i < LANES; i++) railed |= in_w[k][i] == 31 || in_w[k][i] == -32;
          if (railed) begin
            ripple = 0;
            railed_values++;
          end

          // Read the coarse window without its first group
          if (pend[c].main && last - start_clock == first_index) begin
            sums = window_sums(last, 1);
            cordic(sums.si, sums.sq, angle, magnitude);
            window_level = log_level(magnitude) + 93;
            trimmed_loads++;
          end
          value = 8 * longint'(exp_gain[last-4]) + longint'(in_bank[c][sector_bank].gain.acq_level)
              - window_level - ripple;
        end
        // At 8 lanes the coarse window's value is loaded in the clock in which it reaches the sum
        if (LANES == 8 && pend[c].main && gain_start.count < 32) begin
          gain_start.sum += value;
          gain_start.count++;
        end
        if (gain_start.pending && c - start_clock == gain_index) begin
          gain_start.pending = 0;
          if (gain_start.count != 0) begin
            longint reciprocal;
            reciprocal = round_away(32768.0 / real'(gain_start.count));
            load_now = 1;
            code_now = gain_code_of((gain_start.sum * reciprocal) >>> 15);
          end
        end else if (pend[c].load) begin
          load_now = 1;
          code_now = pend[c].code;
        end else if (c == gain_start.default_clock) begin
          load_now = 1;
          code_now = in_bank[c][sector_bank].gain.gain_default;
        end
        if (pend[c].late && gain_start.count == 0 && !gain_start.late_used) begin
          gain_start.late_used = 1;
          pend[c+2].load = 1;
          pend[c+2].code = int'(gain_code_of(value));
        end
        if (LANES == 4 && pend[c].main && gain_start.count < 32) begin
          gain_start.sum += value;
          gain_start.count++;
        end
        if (load_now) begin
          next_accumulator = code_now * 4096;
          gain_loads++;
        end
      end

      if (fit_at[c]) y_visible = y_at[c];

      // Between gates, return to the next sector's zone default or to the held code
      if (!in_adc[c].valid || start) begin
        bit bank;
        crz_retry_e retry;
        longint code;
        bank = start ? in_adc[c].bank : in_next_bank[c];
        retry = start ? in_adc[c].retry : in_next_retry[c];
        code = retry == RETRY_FROZEN ? held_code : in_bank[c][bank].gain.gain_default;
        if (!flush && !in_gain_freeze[c] && code != accumulator / 4096) begin
          if (retry == RETRY_FROZEN) held_returns++;
          else zone_returns++;
        end
        next_accumulator = code * 4096;
      end
      if (in_adc[c].valid) held_code = exp_gain[c];

      // Sector start
      if (start && !flush) begin
        zone = in_bank[c][in_adc[c].bank];
        if (!frozen) begin
          next_integrator = longint'(
              clamp(longint'($signed(zone.timing.freq_default)), -(1 << 15), (1 << 15) - 1)) * 256;
          next_remaining = 0;
        end
        sector_frequency = clamp(longint'($signed(zone.timing.freq_default)), -(1 << 15),
                                 (1 << 15) - 1);
        gear_left = 0;
        if (in_adc[c].retry == RETRY_FROZEN) frozen_sectors++;
        sectors++;
      end

      // Commit the clock, walking the phase home in a channel reset
      if (flush) begin
        longint home_step, home;
        home_step = clamp(wrap(phase_acc, 20), -STEP, STEP);
        home = (phase_acc - home_step) & 20'hFFFFF;
        if (in_rst_n[c] && (home_step == STEP || home_step == -STEP)) home_steps++;
        reset_reference();
        if (in_rst_n[c]) phase_acc = home;
        for (int k = c + 1; k <= c + 5; k++) dd[k].valid = 0;
        forget_acquisition(c);
        if (in_rst_n[c]) resets++;
        continue;
      end
      if (!frozen) begin
        phase_acc = next_phase;
        integrator = next_integrator;
        remaining = next_remaining;
        applied = next_applied;
      end
      if (!in_gain_freeze[c]) accumulator = next_accumulator;
      if (start) begin
        have_start = 1;
        start_clock = c;
        sector_frozen = in_adc[c].retry == RETRY_FROZEN;
        sector_bank = in_adc[c].bank;
        state = sector_frozen ? 0 : 1;
        end_known = 0;
        forget_acquisition(c);
      end

      // Keep the clean clocks of the sector for the second pass
      if (have_start && state != 0 && c - start_clock <= STORE_LAST && store_count < STORE_SIZE
          && clean_clock(c)) begin
        window_t one;
        one = one_clock(c);
        channel_phase(c, store_phase[store_count]);
        store_energy[store_count] = one.se;
        store_index[store_count] = c - start_clock;
        store_count++;
        stored_clocks++;
      end

      adc_starts += int'(start);
      if (in_dec[c].valid && in_dec[c].start) begin
        track = 0;
        dec_starts++;
        last_dec_start = c;
      end else if (in_sync[c]) begin
        track = 1;
      end
      if (in_dec[c].valid) begin
        prev_x = '{in_x[c][LANES-3], in_x[c][LANES-2], in_x[c][LANES-1]};
        prev_y = in_y[c][LANES-1];
        prev_usable = !in_erase[c][LANES-1];
      end else begin
        prev_x = '{0, 0, 0};
        prev_y = 0;
        prev_usable = 0;
      end
    end
  endtask

  // Drive the inputs of clock k
  task automatic drive(int k);
    cfg.chan_rst = in_chan_rst[k];
    cfg.glb = '0;
    cfg.glb.gain_freeze = in_gain_freeze[k];
    cfg.glb.timing_freeze = in_timing_freeze[k];
    cfg.bank[0] = in_bank[k][0];
    cfg.bank[1] = in_bank[k][1];
    rst_n = in_rst_n[k];
    adc.valid = in_adc[k].valid;
    adc.tag = '0;
    adc.tag.start = in_adc[k].start;
    adc.tag.bank = in_adc[k].bank;
    adc.tag.retry = in_adc[k].retry;
    next_bank = in_next_bank[k];
    next_retry = in_next_retry[k];
    adc.erase = '0;
    for (int i = 0; i < LANES; i++) begin
      adc.data[i]  = ADC_W'(in_w[k][i]);
      next_data[i] = k + 1 < CLOCKS ? ADC_W'(in_w[k+1][i]) : '0;
      acq_flag[i]  = in_flag[k][i];
    end
    dec.valid = in_dec[k].valid;
    dec.tag = '0;
    dec.tag.start = in_dec[k].start;
    dec.tag.bank = in_dec[k].bank;
    dec.tag.retry = in_dec[k].retry;
    dec.restart = in_restart[k];
    for (int i = 0; i < LANES; i++) begin
      dec.x[i] = in_x[k][i];
      dec.y[i] = EQ_W'(in_y[k][i]);
      dec.erase[i] = in_erase[k][i];
    end
    acq.preamble = 1'b0;
    acq.sync = in_sync[k];
    acq.sector_end = 1'b0;
  endtask

  initial begin
    int errors;

    if ($test$plusargs("bench=")) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_loops: LANES %0d, seed %0d, %0d clocks", LANES, seed, CLOCKS);
    first_loads = 0;
    clipped_windows = 0;
    railed_values = 0;
    group_rejects = 0;
    sign_rejects = 0;
    sign_coarse_rejects = 0;
    shape_rejects = 0;
    shape_coarse_rejects = 0;
    nearly_shaped_coarse = 0;
    inner_unclean_coarse = 0;
    turned_sectors = 0;
    direction_rejects = 0;
    late_weak_groups = 0;
    unclean_rejects = 0;
    frequency_loads = 0;
    cancels = 0;
    rejected_clocks = 0;
    gain_loads = 0;
    give_ups = 0;
    timing_updates = 0;
    gain_updates = 0;
    geared_sectors = 0;
    geared_updates = 0;
    doubled_updates = 0;
    tripled_updates = 0;
    trimmed_loads = 0;
    sparse_sectors = 0;
    restart_clocks = 0;
    restart_updates = 0;
    frozen_sectors = 0;
    zone_returns = 0;
    held_returns = 0;
    resets = 0;
    home_steps = 0;
    large_steps = 0;
    sectors = 0;
    bare_sectors = 0;
    stored_clocks = 0;
    replayed_clocks = 0;
    held_replays = 0;
    held_bridges = 0;
    long_runs = 0;
    bridged_clocks = 0;
    refit_loads = 0;
    errors = 0;

    build_stimulus();
    $display("tb_loops: stimulus built, running the reference");
    run_model();
    $display(
        "tb_loops: %0d sectors (%0d frozen), %0d coarse windows, %0d frequency loads,", sectors,
        frozen_sectors, first_loads, frequency_loads);
    $display("tb_loops: %0d gain loads, %0d give-ups, %0d timing and %0d gain updates,",
             gain_loads, give_ups, timing_updates, gain_updates);
    $display(
        "tb_loops: %0d full-size phase steps, %0d channel reset clocks, %0d sectors without preamble",
        large_steps, resets, bare_sectors);
    $display("tb_loops: %0d full-size phase steps toward 0 in a channel reset", home_steps);
    $display("tb_loops: %0d fit clocks rejected, %0d flagged clocks cancelled", rejected_clocks,
             cancels);
    $display("tb_loops: %0d sectors of sparse decisions, %0d timing updates doubled, %0d tripled",
             sparse_sectors, doubled_updates, tripled_updates);
    $display("tb_loops: %0d restart clocks, %0d of them in an update", restart_clocks,
             restart_updates);
    $display("tb_loops: %0d coarse gain values read without the first group", trimmed_loads);
    $display("tb_loops: %0d gain returns to a zone default, %0d to the held code", zone_returns,
             held_returns);
    $display("tb_loops: %0d coarse windows with a sample on the rail", clipped_windows);
    $display("tb_loops: %0d gain values without the ripple term for a rail sample",
             railed_values);
    $display("tb_loops: %0d windows kept out by a weak group in a balanced clock", group_rejects);
    $display("tb_loops: %0d coarse windows with a weak group after the first clock",
             late_weak_groups);
    $display("tb_loops: %0d windows kept out by the sign test, %0d of them coarse candidates",
             sign_rejects, sign_coarse_rejects);
    $display("tb_loops: %0d windows kept out by the shape test, %0d of them coarse or gain windows",
             shape_rejects, shape_coarse_rejects);
    $display("tb_loops: %0d coarse windows with one group out of shape", nearly_shaped_coarse);
    $display("tb_loops: %0d late coarse windows with an inner clock unlike the preamble",
             inner_unclean_coarse);
    $display("tb_loops: %0d coarse windows that turn the phase before the fit", turned_sectors);
    $display("tb_loops: %0d fit clocks kept out by the direction test", direction_rejects);
    $display("tb_loops: %0d late coarse candidates kept out by the clean test", unclean_rejects);
    $display("tb_loops: %0d raised-gain starts, %0d timing updates with the raised gain",
             geared_sectors, geared_updates);
    $display("tb_loops: %0d clocks stored, %0d replayed, %0d bridged, %0d second-pass loads",
             stored_clocks, replayed_clocks, bridged_clocks, refit_loads);
    $display("tb_loops: %0d stored and %0d bridge clocks kept out near an unclean run",
             held_replays, held_bridges);
    $display("tb_loops: %0d sectors with an unclean run longer than mark A", long_runs);

    drive(0);
    for (int k = 0; k < CLOCKS - 1; k++) begin
      @(negedge clk);
      // The outputs after k+1 rising edges belong to clock k+1
      if (k + 1 >= 5 && (int'(phase_code) != exp_phase[k+1] || int'(freq) != exp_freq[k+1]
                         || int'(gain_code) != exp_gain[k+1])) begin
        if (errors < 10)
          $display(
              "ERROR clock %0d: phase %0d/%0d freq %0d/%0d gain %0d/%0d",
              k + 1,
              phase_code,
              exp_phase[k+1],
              freq,
              exp_freq[k+1],
              gain_code,
              exp_gain[k+1]
          );
        errors++;
      end
      if (k % 2000 == 0) $display("tb_loops: clock %0d, %0d errors", k, errors);
      drive(k + 1);
    end

    $display("tb_loops: %0d mismatching clocks", errors);
    if (errors == 0 && first_loads >= 5 && frequency_loads >= 3 && cancels >= 1
        && rejected_clocks >= 1 && gain_loads >= 5
        && give_ups >= 1
        && timing_updates >= 200 && gain_updates >= 200 && frozen_sectors >= 1
        && geared_updates >= 200 && refit_loads >= 3 && replayed_clocks >= 1
        && bridged_clocks >= 10 && held_replays >= 1 && held_bridges >= 1
        && doubled_updates >= 20 && tripled_updates >= 20
        && timing_updates - doubled_updates - tripled_updates >= 50
        && trimmed_loads >= 5 && zone_returns >= 5 && held_returns >= 1
        && large_steps >= 5 && home_steps >= 1 && clipped_windows >= 1
        && railed_values >= 1 && restart_clocks >= 1 && restart_updates >= 1
        && sign_rejects >= 10 && direction_rejects >= 10
        && shape_rejects >= 10 && shape_coarse_rejects >= 1 && nearly_shaped_coarse >= 1
        && (LANES == 4 || (turned_sectors >= 10 && inner_unclean_coarse >= 1))
        && (LANES == 8 || sign_coarse_rejects >= 1)
        && (LANES == 4 || (group_rejects >= 1 && late_weak_groups >= 1)))
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
