// End-to-end read testbench

module crz_rd_tb;
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;
  import crz_tb_pkg::*;
  import crz_rd_dpi_pkg::*;

  parameter int unsigned LANES = 8;

  localparam int SECTOR_CLOCKS = (SECTOR_BITS + LANES - 1) / LANES;
  localparam int LEAD_CLOCKS = 4;
  localparam int WRITE_HOLD = SECTOR_CLOCKS + 64;
  localparam int READ_HOLD = SECTOR_CLOCKS + LEAD_CLOCKS + 4;
  localparam real USER_DENSITY = 2.0;
  localparam real SNR_REF = 23.0;
  localparam logic [APB_ADDR_W-1:0] REG_RETRY = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_CODES = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_FREQ = 16'h0034;

  // Timing figures, in T
  localparam real JITTER_TARGET = 0.03;
  localparam real SLIP_LIMIT = 0.5;

  // Lock criterion: the last 8 preamble samples within 0.125 T of a bit centre, and the applied
  // gain error within 1 dB
  localparam int LOCK_SAMPLES = 8;
  localparam real LOCK_PHASE = 0.125;
  localparam real LOCK_GAIN_DB = 1.0;

  // The samples on the ADC pins reach the loops two clocks later, and the model is fed from the
  // pins, so its codes lead the design's by two clocks
  localparam int PIN_TO_ADC = 2;

  localparam int STATUS_AFTER_LAST = 3;

  // Ideal PR4 channel at 2 ADC codes per target unit, read through one tap of 256 on t3
  localparam real PR4_ADC_SCALE = 12.0;
  localparam real PR4_NOISE_CODES = 0.5;

  localparam int NARROW = 3;

  // Gain swing: idle clocks before each -6 dB sector, and pairs per channel and offset in the sweep
  localparam int SWING_GAP = 400;
  localparam int SWING_PAIRS = 16;
  localparam int SWING_LEAD_MAX = 32;

  // Last bit of mark B as written and the last position of window A without the late margin
  localparam int MARK_B_END = SYNC_B_OFFSET + SYNC_BITS - 1;
  localparam int WINDOW_A_END = MARK_B_END + SYNC_BITS;

  localparam int SHARED_EXTRA_LAYERS = 7;
  localparam int PHASE_STEP_MAX = 2 * LANES;
  localparam real ADC_SCALE = 16.0;

  // Preamble defects: length, last start and gate lead in bits, and the asperity
  localparam int DEFECT_BITS = 128;
  localparam int DEFECT_LAST_START = PREAMBLE_BITS - 1;
  localparam int DEFECT_LAST_LEAD = 32;
  localparam real DEFECT_ASPERITY_CODES = 30.0;
  localparam real DEFECT_TA_THRESHOLD = 40.0;
  localparam real DEFECT_DROPOUT_THRESHOLD = 3.0;

  // The loaded Lorentzian puts 28 codes on a unit of readback where the reference channel puts 16,
  // so its defect thresholds, which are in ADC codes, are scaled up by 1.75 as its zone design
  // scales them
  localparam real LOADED_THRESHOLD_SCALE = 28.0 / 16.0;
  localparam int DEFECT_DECAY = 1 << 20;

  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_RETAIN_RELEASE = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_REDECODE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_RETAIN_STATUS = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_CTRL = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_BASE = 16'h0100;
  localparam int CONTROL_REDECODE_ALLOWED = 5;
  localparam logic [31:0] CONTROL_HOLD_LOOPS = 32'h0000_0006;
  localparam int IRQ_REDECODE_REFUSED = 8;
  localparam int IRQ_RD_STATUS_LOST = 13;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_RD_STATUS_LOST = 16'h0134;

  logic clk = 0;
  always #1 clk = ~clk;

  crz_tb_if bus (.clk(clk));
  crz_tb_dut #(.LANES(LANES)) dut (.bus(bus));

  // The control, reset and write benches share the binary and run when +bench names one
`ifdef CRZ_TB_BENCHES
  ctl_wr_benches #(
      .LANES(LANES)
  ) u_benches (
      .clk(clk),
      .bus(bus)
  );
`endif

  crz_tb_env env;
  int model;
  int seed;
  int sectors;
  string scenario;
  int errors = 0;
  real read_snr;

  // Channel offsets of the run and the retry mode written to RETRY
  real ppm = 0.0;
  real gain_error_db = 0.0;
  real read_offset = 0.0;
  int retry_mode = 0;
  int gate_retry = 0;

  // Loop codes against the model
  int model_pending = 0;
  int loop_state[3];
  int loop_errors = 0;
  longint loop_clocks = 0;
  int model_codes[PIN_TO_ADC+1][2];
  int gain_pairs[3][2];
  int reset_clocks = 0;

  // Sampling instants and applied gain codes of the last gate
  real gate_instant[$];
  int gate_gain[$];
  int gate_samples[$];
  int gain_history[3] = '{128, 128, 128};

  // Timing result of the last gate
  bit phase_locked;
  bit gain_locked;
  bit slipped;
  real lock_phase_error;
  real lock_gain_error;
  real jitter_rms;
  real jitter_mean;
  real worst_drift;
  int preamble_sample;
  int gain_default = 128;
  real narrow_adc_scale;

  // Zone images and written sectors
  logic [31:0] zone_image[3][64];
  logic [31:0] reference_zone[64];

  // Parameter bank 0 of the design, read once after reset
  crz_zone_t reset_bank;
  crz_dec_param_t reset_caps;
  if (LANES == 8) begin : g_reset_8
    assign reset_bank = dut.g_large.dut.u_core.u_control.u_zones.bank[0];
  end else begin : g_reset_4
    assign reset_bank = dut.g_small.dut.u_core.u_control.u_zones.bank[0];
  end
  int unsigned zone_words[64];
  crz_tb_packet written[$];
  longint track_position[$];

  // Per-gate settings the checker reads
  int gate_bank = 0;
  int gate_count = 0;
  bit require_good = 1;
  real sector_snr[int];
  real sector_gain[int];
  int sector_retry[int];
  bit allow_uncorrectable[int];
  bit expect_uncorrectable[int];
  bit never_uncorrectable = 0;
  int gate_hold[int];
  bit check_each_gate = 0;
  bit model_write = 0;
  int model_info[$];
  logic [31:0] control_bits = '0;

  // Feed the model with what the design samples, compare the loop codes and record the
  // sampling instants of the gate
  bit rd_gate_seen = 0;
  longint gate_rise_clock = 0;
  longint gate_fall_clock = 0;
  longint gate_fall_before = 0;
  always @(posedge clk) begin
    byte adc[8];
    real instant[8];
    int start;

    if (model >= 0) begin
      for (int i = 0; i < 8; i++) adc[i] = i < LANES ? byte'($signed(bus.adc_data[i])) : 8'sd0;
      start = bus.rst_n && bus.rd_gate && !rd_gate_seen;
      if (start) begin
        gate_bank = gate_count & 1;
        gate_retry = retry_mode;
        gate_count++;
      end
      crz_read_port(model, int'(bus.m_axis_rd_tready));
      void'(crz_read_set_next(model, gate_count & 1, retry_mode));
      model_pending = crz_read_clock(
          model, int'(bus.rst_n), int'(model_chan_rst()), int'(bus.rst_n && bus.rd_gate), start,
          gate_bank, gate_retry, adc
      );
      rd_gate_seen = bus.rst_n && bus.rd_gate;

      void'(crz_read_loops(model, loop_state));
      for (int d = PIN_TO_ADC; d > 0; d--) model_codes[d] = model_codes[d-1];
      model_codes[0] = '{loop_state[0], loop_state[1]};
      reset_clocks = bus.rst_n ? reset_clocks + 1 : 0;

      // Compare the phase code in every clock and the gain code of every gate sample. Between
      // gates the gain code follows the next gate's bank, which the model holds only once the
      // testbench has loaded that zone.
      gain_pairs = '{'{int'(bus.afe_gain_code), model_codes[PIN_TO_ADC][0]}, gain_pairs[0],
                     gain_pairs[1]};
      if (reset_clocks > PIN_TO_ADC + 4) begin
        bit gain_differs;
        gain_differs = bus.rd_gate && gain_pairs[2][0] != gain_pairs[2][1];
        loop_clocks++;
        if (gain_differs || int'(bus.afe_phase_code) != model_codes[PIN_TO_ADC][1]) begin
          loop_errors++;
          if (loop_errors <= 10)
            fail($sformatf(
                 "clock %0d gate %0d: gain_code %0d phase_code %0d, model %0d %0d",
                 env.clock() - 1,
                 gate_count - 1,
                 bus.afe_gain_code,
                 bus.afe_phase_code,
                 model_codes[PIN_TO_ADC][0],
                 model_codes[PIN_TO_ADC][1]
                 ));
        end
      end

      // Record the instants and the gain code that the AFE applied to them
      if (env != null && bus.rst_n && bus.rd_gate) begin
        if (start) begin
          gate_instant.delete();
          gate_gain.delete();
          gate_samples.delete();
        end
        crz_chan_instants(env.afe.handle, instant);
        for (int i = 0; i < LANES; i++) gate_instant.push_back(instant[i]);
        for (int i = 0; i < LANES; i++) gate_samples.push_back(int'(adc[i]));
        gate_gain.push_back(gain_history[1]);
      end
      gain_history = '{int'(bus.afe_gain_code), gain_history[0], gain_history[1]};
    end
  end

  // The model takes a soft reset in the 16 clocks from the access clock of the CONTROL write,
  // because its loop codes lead the design's by two clocks and the design's reset codes show
  // from the second reset clock
  longint chan_reset_access = -1;

  function automatic bit model_chan_rst();
    longint now = env == null ? 0 : env.clock();
    return chan_reset_access >= 0 && now >= chan_reset_access &&
        now < chan_reset_access + CHAN_RESET_CLOCKS;
  endfunction

  // Phase-code step at the AFE port in every clock. Only rst_n low excuses a step, in its clocks
  // and the clock after them.
  int phase_last = 0;
  bit phase_excused = 1;
  int phase_step_errors = 0;
  always @(posedge clk) begin
    int step;

    step = (int'(bus.afe_phase_code) - phase_last + 192) % 128 - 64;
    if (bus.rst_n === 1'b1 && !phase_excused && (step > PHASE_STEP_MAX || step < -PHASE_STEP_MAX))
      begin
      phase_step_errors++;
      if (phase_step_errors <= 10)
        fail($sformatf("clock %0d: phase code steps from %0d to %0d, more than %0d codes",
                       crz_tb_clock(), phase_last, bus.afe_phase_code, PHASE_STEP_MAX));
    end
    phase_last = int'(bus.afe_phase_code);
    phase_excused = bus.rst_n !== 1'b1;
  end

  function automatic void fail(string message);
    errors++;
    $display("TEST FAILED: %s", message);
  endfunction

  typedef string text_list_t[$];

  // Split a plusarg list at its semicolons
  function automatic text_list_t split_list(string text);
    text_list_t items;
    int from = 0;
    for (int i = 0; i <= text.len() && text.len() > 0; i++) begin
      if (i < text.len() && text[i] != ";") continue;
      items.push_back(text.substr(from, i - 1));
      from = i + 1;
    end
    return items;
  endfunction

  // Design a zone for the test channel and give it to the model's banks
  task automatic design_zone(int index, int target0, int target1, int target2);
    int target[3];
    int delay;

    target[0] = target0;
    target[1] = target1;
    target[2] = target2;
    delay = crz_model_design_zone(USER_DENSITY, SNR_REF, target, seed, zone_words);
    if (delay < 0) fail("zone design failed");
    foreach (zone_words[w]) zone_image[index][w] = zone_words[w];
    $display("zone %0d: target [%0d %0d %0d], equalizer delay %0d", index, target0, target1,
             target2, delay);
  endtask

  task automatic model_zone(int bank, int zone);
    foreach (zone_words[w]) zone_words[w] = zone_image[zone][w];
    void'(crz_read_set_zone(model, bank, zone_words, zone));
  endtask

  task automatic load_zone(int zone);
    logic [31:0] image[ZONE_WORDS];
    bit failed;

    foreach (image[w]) image[w] = zone_image[zone][w];
    env.load_zone(zone, image, failed);
    if (failed) fail($sformatf("zone %0d load reported PSLVERR", zone));
  endtask

  // Fixed payload of the next sectors written, random when empty
  int unsigned payload[$];

  // Write the 2T pattern over mark A of the next sectors written
  bit mark_a_blank = 0;

  // Code bits to invert in the next sectors written, as offsets into the sector
  int flip_code_bits[$];

  // Code words to write over the next sectors written, each by the sector bit it ends on
  int over_end[$];
  logic [31:0] over_word[$];

  // Put sectors on the track from the write model, spaced as the design's back-to-back gates
  // place them. This takes no clock, so tests whose case lies on the read side use it
  // (+model_write) and leave the write path to the write and end-to-end tests.
  task automatic write_track(int count);
    int unsigned words[SECTOR_WORDS];
    byte unsigned precomp_table[8];
    byte unsigned nrz[SECTOR_BITS];
    byte unsigned precomp[SECTOR_BITS];
    byte unsigned chunk_nrz[8];
    byte unsigned chunk_precomp[8];
    longint position;

    foreach (precomp_table[i]) precomp_table[i] = 0;
    position = track_position.size() != 0 ? track_position[$] + longint'((WRITE_HOLD + 2) * LANES)
                                          : (env.clock() + 2000) * LANES;
    for (int s = 0; s < count; s++) begin
      crz_tb_packet packet = new();
      for (int w = 0; w < SECTOR_WORDS; w++)
        packet.words.push_back(payload.size() == SECTOR_WORDS ? payload[w] : $urandom());
      written.push_back(packet);
      foreach (words[w]) words[w] = packet.words[w];
      crz_model_write_sector(words, precomp_table, 0, nrz, precomp);

      // Continue the preamble through mark A. The mark has 16 ones like the pattern, so the NRZ
      // level after it and every later bit stay as written.
      if (mark_a_blank) begin
        byte unsigned level = nrz[SYNC_A_OFFSET+SYNC_BITS-1];
        for (int b = SYNC_A_OFFSET; b < SYNC_A_OFFSET + SYNC_BITS; b++) nrz[b] = nrz[b-4];
        if (nrz[SYNC_A_OFFSET+SYNC_BITS-1] != level)
          fail("the 2T pattern over mark A changes the NRZ level after it");
      end

      // Put each word on the code bits that end at its bit, earliest bit first. An even count of
      // ones in the word and in the bits it replaces leaves the NRZ level after it as written.
      foreach (over_end[o]) begin
        byte unsigned level = nrz[over_end[o]];
        for (int i = 0; i < 32; i++) begin
          int b = over_end[o] - 31 + i;
          nrz[b] = nrz[b-1] ^ 8'(over_word[o][31-i]);
        end
        if (nrz[over_end[o]] != level)
          fail($sformatf("word %08h ending on bit %0d changes the NRZ level after it",
                         over_word[o], over_end[o]));
      end

      // Invert code bit b by inverting the NRZ from bit b on
      foreach (flip_code_bits[f])
        for (int b = flip_code_bits[f]; b < SECTOR_BITS; b++) nrz[b] ^= 8'd1;

      // Write in lane-wide chunks, in the order the design's write port gives the bits
      for (int k = 0; k < SECTOR_BITS; k += LANES) begin
        for (int i = 0; i < 8; i++) begin
          chunk_nrz[i] = i < LANES && k + i < SECTOR_BITS ? nrz[k+i] : 8'd0;
          chunk_precomp[i] = 0;
        end
        void'(crz_chan_write(env.afe.handle, int'(position) + k, LANES, chunk_nrz, chunk_precomp));
      end
      track_position.push_back(position);
      position += longint'((WRITE_HOLD + 2) * LANES);
    end
    $display("wrote %0d sectors from the write model", count);
  endtask

  // Write sectors back to back and record where each one lies on the track
  task automatic write_sectors(int count);
    int sectors_before = env.wr_monitor.sectors.size();
    int done_before = env.wr_source.done.size();
    longint rise;

    if (model_write) begin
      write_track(count);
      return;
    end

    for (int s = 0; s < count; s++) begin
      crz_tb_packet packet = new();
      for (int w = 0; w < SECTOR_WORDS; w++)
        packet.words.push_back(payload.size() == SECTOR_WORDS ? payload[w] : $urandom());
      written.push_back(packet);
      env.wr_source.send(packet);
    end

    // Raise each gate once its packet has had time to be encoded
    for (int s = 0; s < count; s++) begin
      while (env.wr_source.done.size() < done_before + s + 1) @(posedge clk);
      while (env.clock() < env.wr_source.done[done_before+s].last_clock + 1500) @(posedge clk);
      env.gates.pulse(1, WRITE_HOLD, rise);
    end
    repeat (200) @(posedge clk);
    if (env.wr_monitor.sectors.size() != sectors_before + count)
      fail($sformatf(
           "%0d sectors on the write port, expected %0d",
           env.wr_monitor.sectors.size() - sectors_before,
           count
           ));
    for (int s = sectors_before; s < env.wr_monitor.sectors.size(); s++)
      track_position.push_back(env.wr_monitor.sectors[s].first_clock * LANES);
    $display("wrote %0d sectors", count);
  endtask

  // Read sectors first to last. Each gate rises on the clock whose first sample lies nearest
  // LEAD_CLOCKS clocks of bits ahead of its sector, which follows any frequency offset and phase.
  task automatic read_sectors(int first, int count, int noisy_sector = -1, real noisy_snr = 0.0,
                              real initial_phase = 9.0, int preamble_at = -1);
    longint start_clock = env.clock() + 20;
    longint base;
    real target;
    real shift;

    if (track_position.size() < first + count) begin
      fail($sformatf(
           "only %0d sectors on the track, %0d to read", track_position.size(), first + count));
      return;
    end
    base = track_position[first] - longint'(LEAD_CLOCKS * LANES) - 10 * LANES;

    env.afe.align(start_clock, real'(base));
    while (env.clock() < start_clock) @(posedge clk);
    for (int s = first; s < first + count; s++) begin
      if (sector_retry.exists(s)) set_retry(sector_retry[s]);
      target = real'(track_position[s] - longint'(LEAD_CLOCKS * LANES)) + 0.5 - real'(LANES) / 2.0;
      do @(posedge clk); while (crz_chan_next_instant(env.afe.handle) < target);

      // Move the first sample of the gate to the requested offset from its bit centre
      if (initial_phase < 1.0) begin
        shift = initial_phase - crz_chan_timing_error(crz_chan_next_instant(env.afe.handle));
        shift -= $floor(shift + 0.5);

        // Slide the track by whole bits so that the preamble starts on the requested sample
        if (preamble_at >= 0)
          shift += $ceil(
              real'(track_position[s]) - crz_chan_next_instant(env.afe.handle) - shift
          ) - real'(preamble_at);
        env.afe.set("read_offset", read_offset + shift);
        read_offset += shift;
      end
      @(negedge clk);
      if (s == noisy_sector) env.afe.set("snr_db", noisy_snr);
      else if (sector_snr.exists(s)) env.afe.set("snr_db", sector_snr[s]);
      else env.afe.set("snr_db", read_snr);
      if (sector_gain.exists(s)) begin
        env.afe.set("gain_error_db", sector_gain[s]);
        gain_error_db = sector_gain[s];
      end
      bus.rd_gate = 1;
      gate_rise_clock = env.clock();
      repeat (gate_hold.exists(s) ? gate_hold[s] : READ_HOLD) @(negedge clk);
      bus.rd_gate = 0;
      gate_fall_clock = env.clock();
      env.afe.set("snr_db", read_snr);

      // Measure every gate while the next one is still ahead
      if (check_each_gate) begin
        measure_timing(s);
        report_timing($sformatf("sector %0d", s));
        check_timing($sformatf("sector %0d", s));
      end
    end
  endtask

  // Set the frequency offset, gain error and initial phase of the channel
  task automatic set_offsets(real ppm_value, real gain_db, real offset);
    env.afe.set("ppm", ppm_value);
    env.afe.set("gain_error_db", gain_db);
    env.afe.set("read_offset", offset);
  endtask

  // Lock at the end of the preamble, jitter over the data field and slips of the last gate of
  // sector s. Bits from skip_first to skip_last (track positions) stay out of the jitter. The
  // lock samples, which also give the reference of the drift, end before track offset lock_end.
  task automatic measure_timing(int s, int skip_first = -1, int skip_last = -1,
                                int lock_end = PREAMBLE_BITS);
    longint sector_start = track_position[s];
    longint offset;
    real error;
    real reference = 0.0;
    real drift;
    real sum = 0.0;
    real square = 0.0;
    int count = 0;
    int lock_count = 0;
    int lock_index = -1;

    phase_locked = 1;
    gain_locked = 1;
    lock_phase_error = 0.0;
    lock_gain_error = 0.0;
    worst_drift = 0.0;
    preamble_sample = -1;

    foreach (gate_instant[k]) begin
      // spoil the jitter on a sample whose instant is not a number, so the gate fails
      if (gate_instant[k] != gate_instant[k]) begin
        sum = gate_instant[k];
        continue;
      end
      offset = longint'($floor(gate_instant[k])) - sector_start;
      error = crz_chan_timing_error(gate_instant[k]);
      if (offset == 0 && preamble_sample < 0) preamble_sample = k;

      // Phase and gain of the last preamble samples
      if (offset >= lock_end - LOCK_SAMPLES && offset < lock_end) begin
        real gain_error = 0.1 * real'(gate_gain[k/LANES] - gain_default) + gain_error_db;
        lock_count++;
        if (error > LOCK_PHASE || error < -LOCK_PHASE) phase_locked = 0;
        if (gain_error > LOCK_GAIN_DB || gain_error < -LOCK_GAIN_DB) gain_locked = 0;
        if (error * error > lock_phase_error * lock_phase_error) lock_phase_error = error;
        if (gain_error * gain_error > lock_gain_error * lock_gain_error)
          lock_gain_error = gain_error;
        lock_index = k;
        reference = gate_instant[k] - real'(k);
      end

      // Drift from the last preamble sample and jitter over the data field
      if (lock_index >= 0) begin
        drift = gate_instant[k] - real'(k) - reference;
        if (drift < 0.0) drift = -drift;
        if (drift > worst_drift) worst_drift = drift;
      end
      if (offset >= DATA_OFFSET && offset < DATA_OFFSET + DATA_BITS &&
          !(offset + sector_start >= skip_first && offset + sector_start <= skip_last)) begin
        sum += error;
        square += error * error;
        count++;
      end
    end
    if (lock_count == 0 || count < DATA_BITS / 2) begin
      fail($sformatf("gate of sector %0d: %0d preamble and %0d data samples measured", s,
                     lock_count, count));
      phase_locked = 0;
      gain_locked = 0;
      count = count == 0 ? 1 : count;
    end
    jitter_mean = sum / real'(count);
    jitter_rms = square / real'(count) - jitter_mean * jitter_mean;
    // keep a jitter that is not a number, so that the checks below fail on it
    jitter_rms = jitter_rms > 0.0 ? $sqrt(jitter_rms) : (jitter_rms < 0.0 ? 0.0 : jitter_rms);
    slipped = worst_drift > SLIP_LIMIT;
  endtask

  function automatic void report_timing(string name);
    $display(
        "timing %s: gain lock %s (%0.1f dB), phase lock %s (%0.3f T), jitter %0.2f %% T RMS (mean %0.2f %%), drift %0.3f T, slip %s",
        name, gain_locked ? "yes" : "NO", lock_gain_error, phase_locked ? "yes" : "NO",
        lock_phase_error, 100.0 * jitter_rms, 100.0 * jitter_mean, worst_drift,
        slipped ? "YES" : "no");
  endfunction

  // Fail a gate that is not locked at the end of its preamble, slips or jitters too much
  function automatic void check_timing(string name);
    if (!phase_locked)
      fail($sformatf("%s: phase not locked at the end of the preamble (%0.3f T)", name,
                     lock_phase_error));
    if (!gain_locked)
      fail($sformatf("%s: gain not locked at the end of the preamble (%0.1f dB)", name,
                     lock_gain_error));
    if (slipped) fail($sformatf("%s: cycle slip (drift %0.3f T)", name, worst_drift));
    if (!(jitter_rms < JITTER_TARGET))
      fail($sformatf("%s: jitter %0.2f %% T RMS, at or over the %0.0f %% target", name,
                     100.0 * jitter_rms, 100.0 * JITTER_TARGET));
  endfunction

  // RMS timing error of the samples of track bits first to last
  function automatic real span_rms(int first, int last);
    real square = 0.0;
    int count = 0;
    foreach (gate_instant[k]) begin
      if ($floor(gate_instant[k]) >= first && $floor(gate_instant[k]) <= last) begin
        real error = crz_chan_timing_error(gate_instant[k]);
        square += error * error;
        count++;
      end
    end
    return count == 0 ? 1.0 : $sqrt(square / real'(count));
  endfunction

  // Drop the read results of earlier gates before a new check_reads
  function automatic void clear_reads();
    env.rd_sink.packets.delete();
    env.rd_sink.current = new();
    env.status_sink.statuses.delete();
  endfunction

  // Compare the loop registers on APB with the model, once the last updates of the gate are in
  task automatic check_loop_registers();
    logic [31:0] codes;
    logic [31:0] freq;
    bit failed;

    while (bus.rd_gate) @(posedge clk);
    repeat (64) @(posedge clk);

    env.apb.read(REG_LOOP_FREQ, freq, failed);
    if (failed) fail("LOOP_FREQ read reported PSLVERR");
    if (int'(freq) != loop_state[2])
      fail($sformatf("LOOP_FREQ %0d, model freq %0d", $signed(freq), loop_state[2]));
    env.apb.read(REG_LOOP_CODES, codes, failed);
    if (failed) fail("LOOP_CODES read reported PSLVERR");
    if (int'(codes[7:0]) != loop_state[0])
      fail($sformatf("LOOP_CODES gain %0d, model %0d", codes[7:0], loop_state[0]));
    $display("loop registers: gain %0d phase %0d freq %0d", codes[7:0], codes[14:8],
             $signed(freq));
  endtask

  // Read one sector and report lock, jitter, slips and the decode
  task automatic read_point(int s, string name, output bit good, input real initial_phase = 9.0,
                            input int preamble_at = -1, input int lock_end = PREAMBLE_BITS);
    crz_tb_status statuses[$];
    int errors_before = errors;

    clear_reads();
    read_sectors(s, 1, -1, 0.0, initial_phase, preamble_at);
    check_reads(s, 1, 200000);
    measure_timing(s, -1, -1, lock_end);
    env.status_sink.select(0, statuses);
    good = errors == errors_before && statuses.size() == 1 &&
        statuses[0].status.result == RESULT_GOOD;
    $display(
        "point %s: gain lock %s (%0.1f dB), phase lock %s (%0.3f T), jitter %0.2f %% T RMS (mean %0.2f %%), drift %0.3f T, slip %s, sector %s, preamble from gate sample %0d",
        name, gain_locked ? "yes" : "NO", lock_gain_error, phase_locked ? "yes" : "NO",
        lock_phase_error, 100.0 * jitter_rms, 100.0 * jitter_mean, worst_drift,
        slipped ? "YES" : "no", good ? "good" : "FAILED", preamble_sample);
  endtask

  // Find the layer counts of a stopped pass at which the model's decoder gives the design's
  // iterations, corrected bits and data. The point at which a stop lands depends on the decoder's
  // pipeline, so the design's layer count is taken from its result and only the iteration count
  // must equal the model's own.
  task automatic check_stopped(int sector, crz_status_t got, crz_status_t want, int budget,
                               int packet, longint clock);
    crz_status_t masked_got = got;
    crz_status_t masked_want = want;
    int rerun[4];
    int unsigned rerun_words[1024];
    int own;
    string found = "";

    if (LANES == 4 && want.global_iters == 2) begin
      check_shared_stop(sector, got, want, budget, packet, clock);
      return;
    end

    masked_got.corrected_bits = '0;
    masked_want.corrected_bits = '0;
    if (masked_got != masked_want)
      fail($sformatf("sector %0d (stopped, clock %0d): status %016h, expected %016h apart from the corrected bits",
                     sector, clock, got, want));

    if (crz_read_rerun(model, -1, rerun, rerun_words) != 1) begin
      fail($sformatf("sector %0d (stopped): the model kept no decoder pass", sector));
      return;
    end
    own = rerun[3];

    // Try every layer count of the design's iterations
    for (int layers = 0; layers <= own + int'(LDPC_ROWS); layers++) begin
      void'(crz_read_rerun(model, layers, rerun, rerun_words));
      if (rerun[0] != int'(got.local_iters) || rerun[2] != int'(got.corrected_bits) || rerun[1] != 0)
        continue;
      if (same_packet(packet, rerun_words)) found = {found, $sformatf(" %0d", layers)};
    end
    if (found == "") found = " none";
    $display("sector %0d (stopped): model stops after %0d layers, %0d clocks after its iteration start, design matches layers%s",
             sector, own, budget, found);
    if (found == " none")
      fail($sformatf("sector %0d (stopped): %0d iterations, %0d corrected bits and the data match the model's decoder at no layer count",
                     sector, got.local_iters, got.corrected_bits));
  endtask

  // Tell whether a packet holds exactly the given words
  function automatic bit same_packet(int packet, input int unsigned words[1024]);
    if (packet >= env.rd_sink.packets.size()) return 0;
    if (env.rd_sink.packets[packet].words.size() != SECTOR_WORDS) return 0;
    foreach (env.rd_sink.packets[packet].words[w])
      if (env.rd_sink.packets[packet].words[w] != words[w]) return 0;
    return 1;
  endfunction

  // A stopped 4-lane second pass completes 0 to SHARED_EXTRA_LAYERS layers more than the model,
  // because the model times the shared soft detector with its largest measured latencies. Its
  // iteration count must follow from a layer count in that range, and the model's decoder run
  // for that many layers must give the design's status and data bit for bit.
  task automatic check_shared_stop(int sector, crz_status_t got, crz_status_t want, int budget,
                                   int packet, longint clock);
    int rerun[4];
    int unsigned rerun_words[1024];
    int own;
    int least;
    int most;
    string found = "";
    string tried = "";

    if (crz_read_rerun(model, -1, rerun, rerun_words) != 1) begin
      fail($sformatf("sector %0d (stopped): the model kept no decoder pass", sector));
      return;
    end
    own = rerun[3];
    least = (own + int'(LDPC_ROWS) - 1) / int'(LDPC_ROWS);
    most = (own + SHARED_EXTRA_LAYERS + int'(LDPC_ROWS) - 1) / int'(LDPC_ROWS);
    if (int'(got.local_iters) < least || int'(got.local_iters) > most)
      fail($sformatf("sector %0d (stopped, clock %0d): %0d iterations, %0d to %0d allowed for %0d to %0d layers",
                     sector, clock, got.local_iters, least, most, own, own + SHARED_EXTRA_LAYERS));

    // Run the model for each layer count in range that gives the design's iterations
    for (int layers = own; layers <= own + SHARED_EXTRA_LAYERS; layers++) begin
      crz_status_t expected = want;

      if ((layers + int'(LDPC_ROWS) - 1) / int'(LDPC_ROWS) != int'(got.local_iters)) continue;
      void'(crz_read_rerun(model, layers, rerun, rerun_words));
      expected.local_iters = rerun[0];
      expected.corrected_bits = rerun[2] > 65535 ? 16'hFFFF : rerun[2];
      if (rerun[1] != 0) expected.result = RESULT_GOOD;
      tried = {tried, $sformatf(" %0d (%016h)", layers, expected)};
      if (got == expected && same_packet(packet, rerun_words))
        found = {found, $sformatf(" %0d", layers)};
    end
    $display("sector %0d (stopped): model stops after %0d layers, %0d clocks after its iteration start, design reports %0d iterations and matches layers%s",
             sector, own, budget, got.local_iters, found == "" ? " none" : found);
    if (found == "")
      fail($sformatf("sector %0d (stopped, clock %0d): status %016h and data match the model at no layer count from %0d to %0d with %0d iterations, tried%s",
                     sector, clock, got, own, own + SHARED_EXTRA_LAYERS, got.local_iters,
                     tried == "" ? " none" : tried));
  endtask

  // Check the clocks from the last word of a packet to its status on the port. A status of either
  // direction that goes out in between holds the merge, so the sector is then only reported.
  task automatic check_status_latency(int sector, longint last_word, longint offered);
    longint after = offered - last_word;
    bit held = 0;
    string note = "";

    foreach (env.status_sink.statuses[i])
      if (env.status_sink.statuses[i].clock >= last_word && env.status_sink.statuses[i].clock < offered)
        held = 1;
    if (held) note = ", behind another status";
    $display("sector %0d: status offered %0d clocks after the last word%s", sector, after, note);
    if (!held && after != STATUS_AFTER_LAST)
      fail($sformatf("sector %0d: status offered %0d clocks after the last word, %0d required",
                     sector, after, STATUS_AFTER_LAST));
  endtask

  // Compare each read status and packet with the model, in gate order
  task automatic check_reads(int first, int count, int timeout_clocks);
    crz_tb_status statuses[$];
    int unsigned status_words[2];
    int unsigned want_words[1024];
    int info[16];
    int packet = 0;
    int waited = 0;

    do begin
      @(posedge clk);
      waited++;
      env.status_sink.select(0, statuses);
    end while (statuses.size() < count && waited < timeout_clocks);
    if (statuses.size() != count)
      fail($sformatf("%0d read statuses, expected %0d", statuses.size(), count));

    // The model settles a result with its own schedule, which may trail the design a little
    waited = 0;
    while (model_pending < count && waited < 20000) begin
      @(posedge clk);
      waited++;
    end

    for (int s = 0; s < statuses.size() && s < count; s++) begin
      crz_status_t got = statuses[s].status;
      crz_status_t want;
      int sector = first + s;
      bit exact;
      bit stopped;

      // A sector that misses its sync is reported before its gate ends, and the model
      // reports it only when the decisions of the gate are complete
      for (int wait_clocks = 0; model_pending == 0 && wait_clocks < 2000; wait_clocks++)
        @(posedge clk);
      if (crz_read_next(model, status_words, want_words, info) != 1) begin
        fail($sformatf("sector %0d: the model has no result", sector));
        continue;
      end
      model_pending--;
      foreach (info[i]) model_info.push_back(info[i]);
      want = crz_status_t'({status_words[1], status_words[0]});
      exact = info[8] == 0;
      $display(
          "sector %0d: status seq %0d result %0d iters %0d/%0d corrected %0d erased %0d, model seq %0d result %0d iters %0d/%0d corrected %0d erased %0d stopped %0d, first pass %0d, frame %0d sync A %0d B %0d",
          sector, got.seq, got.result, got.global_iters, got.local_iters, got.corrected_bits,
          got.erased_bits, want.seq, want.result, want.global_iters, want.local_iters,
          want.corrected_bits, want.erased_bits, info[8], info[7], info[3], info[4], info[5]);

      if (expect_uncorrectable.exists(sector) && got.result == RESULT_GOOD)
        fail($sformatf("sector %0d: reported GOOD, expected never GOOD", sector));
      if (never_uncorrectable && got.result == RESULT_UNCORRECTABLE)
        fail($sformatf("sector %0d: reported UNCORRECTABLE under a read-data stall", sector));

      // Every other sector read at the reference SNR must decode, whatever the model says
      if (require_good && read_snr >= SNR_REF && !sector_snr.exists(sector) &&
          got.result != RESULT_GOOD && !allow_uncorrectable.exists(sector))
        fail($sformatf("sector %0d: result %0d, expected GOOD", sector, got.result));

      // A pass cut at its stop time must give the model's run for the layers completed by then
      stopped = !exact && info[0] != 0 && got.result != RESULT_GOOD &&
          !allow_uncorrectable.exists(sector);
      if (stopped) begin
        check_stopped(sector, got, want, info[14], packet, statuses[s].clock);
      end else if (!exact || (got.result == RESULT_UNCORRECTABLE && allow_uncorrectable.exists(sector)))
        begin
        if (got.seq != want.seq || (got.result != RESULT_UNCORRECTABLE && got.result != RESULT_GOOD))
          fail($sformatf("sector %0d: seq %0d result %0d, model seq %0d result %0d", sector,
                         got.seq, got.result, want.seq, want.result));
      end else if (got != want) begin
        fail($sformatf(
             "sector %0d (clock %0d): status %016h, expected %016h",
             sector,
             statuses[s].clock,
             got,
             want
             ));
      end

      // Data of decoded sectors
      if (got.result == RESULT_GOOD || got.result == RESULT_UNCORRECTABLE) begin
        if (packet >= env.rd_sink.packets.size()) begin
          fail($sformatf("sector %0d: no read data packet", sector));
          continue;
        end
        if (env.rd_sink.packets[packet].words.size() != SECTOR_WORDS)
          fail($sformatf(
               "sector %0d: packet of %0d words", sector, env.rd_sink.packets[packet].words.size()
               ));
        for (int w = 0; w < SECTOR_WORDS && w < env.rd_sink.packets[packet].words.size(); w++) begin
          int unsigned data = env.rd_sink.packets[packet].words[w];
          int written_sector = int'(got.seq);
          if (got.result == RESULT_GOOD && written_sector < written.size() &&
              data != written[written_sector].words[w]) begin
            fail($sformatf("sector %0d word %0d: %08h, written %08h", sector, w, data,
                           written[written_sector].words[w]));
            break;
          end
          if (exact && got == want && data != want_words[w]) begin
            fail($sformatf("sector %0d word %0d: %08h, model %08h", sector, w, data, want_words[w]
                 ));
            break;
          end
        end
        $display("sector %0d: data from clock %0d to %0d, status at clock %0d, model grant %0d final %0d",
                 sector, env.rd_sink.packets[packet].first_clock, env.rd_sink.packets[packet].last_clock,
                 statuses[s].clock, info[12], info[13]);
        check_status_latency(sector, env.rd_sink.packets[packet].last_clock, statuses[s].offered);

        // Check that a word went out in every clock with tready high once the packet had begun
        if (env.rd_sink.packets[packet].ready_clocks != longint'(env.rd_sink.packets[packet].words.size()))
          fail($sformatf("sector %0d: %0d words in %0d clocks with tready high", sector,
                         env.rd_sink.packets[packet].words.size(), env.rd_sink.packets[packet].ready_clocks));
        packet++;
      end
    end
    if (packet != env.rd_sink.packets.size())
      fail($sformatf("%0d read packets, %0d expected", env.rd_sink.packets.size(), packet));
  endtask

  // Register access with a failure on PSLVERR
  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit failed;
    env.apb.write(addr, data, failed);
    if (failed) fail($sformatf("APB write of %08h to %04h reported PSLVERR", data, addr));
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit failed;
    env.apb.read(addr, data, failed);
    if (failed) fail($sformatf("APB read of %04h reported PSLVERR", addr));
  endtask

  task automatic set_retry(int mode);
    reg_write(REG_RETRY, 32'(mode));
    retry_mode = mode;
    $display("retry mode %0d", mode);
  endtask

  // Snapshot the statistics and compare them with the read statuses seen
  task automatic check_statistics();
    crz_tb_status statuses[$];
    logic [31:0] value;
    longint want[12];

    env.status_sink.select(0, statuses);
    foreach (want[i]) want[i] = -1;
    want[0] = statuses.size();
    want[1] = 0;
    want[2] = 0;
    want[4] = 0;
    want[9] = 0;
    want[10] = 0;
    foreach (statuses[i]) begin
      crz_status_t status = statuses[i].status;
      if (status.result == RESULT_GOOD) want[1]++;
      if (status.result == RESULT_UNCORRECTABLE) want[2]++;
      if (status.result == RESULT_OVERRUN) want[4]++;
      want[9] += status.local_iters;
      if (status.global_iters >= 2) want[10]++;
    end
    reg_write(REG_STATS_CTRL, 1);
    repeat (4) @(posedge clk);
    foreach (want[i]) begin
      if (want[i] < 0) continue;
      reg_read(REG_STAT_BASE + APB_ADDR_W'(4 * i), value);
      $display("statistics: counter at %04h reads %0d, statuses give %0d", REG_STAT_BASE + 4 * i,
               value, want[i]);
      if (longint'(value) != want[i])
        fail($sformatf("STAT register %04h reads %0d, expected %0d", REG_STAT_BASE + 4 * i, value,
                       want[i]));
    end
  endtask

  task automatic setup(int zones);
    int cap;

    env = new(bus, LANES, seed);
    env.afe.set("user_density", USER_DENSITY);
    env.afe.set("snr_db", SNR_REF);
    env.start();
    env.reset(10);
    repeat (4) @(posedge clk);
    reset_caps = reset_bank.dec;
    design_zone(0, 3, 0, -3);
    if (zones > 1) design_zone(1, 2, 1, -3);
    if ($value$plusargs("cap_first=%d", cap)) set_field(0, 28, 0, 6, cap);
    if ($value$plusargs("cap_second=%d", cap)) set_field(0, 28, 8, 6, cap);
    if ($value$plusargs("cap_first_ext=%d", cap)) set_field(0, 28, 16, 6, cap);
    if ($value$plusargs("cap_second_ext=%d", cap)) set_field(0, 28, 24, 6, cap);
    $display("zone 0 caps: first %0d, second %0d, extended %0d and %0d", zone_image[0][28][5:0],
             zone_image[0][28][13:8], zone_image[0][28][21:16], zone_image[0][28][29:24]);
    model_zone(0, 0);
    model_zone(1, 0);
    load_zone(0);
    gain_default = int'(zone_image[0][14][7:0]);
    reference_zone = zone_image[0];
  endtask

  // Scenarios
  task automatic back_to_back();
    write_sectors(sectors);
    read_sectors(0, sectors);
    check_reads(0, sectors, 200000);
  endtask

  task automatic uncorrectable();
    write_sectors(sectors);
    expect_uncorrectable[1] = 1;
    allow_uncorrectable[1]  = 1;
    read_sectors(0, sectors, 1, 20.0);
    check_reads(0, sectors, 400000);
  endtask

  task automatic throughput();
    longint first_clock;
    longint last_clock;
    crz_tb_status statuses[$];
    int good = 0;

    env.rd_sink.stall_percent = 0;
    env.status_sink.stall_percent = 0;
    write_sectors(sectors);
    first_clock = env.clock();
    read_sectors(0, sectors);
    check_reads(0, sectors, 200000);
    last_clock = env.clock();
    env.status_sink.select(0, statuses);
    foreach (statuses[i]) if (statuses[i].status.result == RESULT_GOOD) good++;
    $display(
        "throughput: %0d of %0d back-to-back sectors good, none dropped: %s, %0.1f bits per clock over %0d clocks",
        good, sectors, good == sectors ? "yes" : "no",
        real'(sectors) * real'(USER_BITS - CRC_W) / real'(last_clock - first_clock),
        last_clock - first_clock);
    if (good != sectors) fail("sectors were dropped or failed at the reference SNR");

    // Check one word per clock in every packet, because the port is never stalled
    foreach (env.rd_sink.packets[p]) begin
      longint span = env.rd_sink.packets[p].last_clock - env.rd_sink.packets[p].first_clock + 1;

      $display("throughput: packet %0d takes %0d clocks for %0d words", p, span,
               env.rd_sink.packets[p].words.size());
      if (span != longint'(env.rd_sink.packets[p].words.size()))
        fail($sformatf("packet %0d: %0d words over %0d clocks with tready high", p,
                       env.rd_sink.packets[p].words.size(), span));
    end
  endtask


  // Set a zone field in the designed image
  function automatic void set_field(int zone, int word, int low, int width, int value);
    logic [31:0] mask = ((32'd1 << width) - 1) << low;
    zone_image[zone][word] = (zone_image[zone][word] & ~mask) | ((32'(value) << low) & mask);
  endfunction

  task automatic reload_zone();
    model_zone(0, 0);
    model_zone(1, 0);
    load_zone(0);
  endtask

  task automatic erasure_burst();
    set_field(0, 0, 24, 8, 4);
    set_field(0, 1, 0, 5, 24);
    set_field(0, 1, 8, 5, 8);
    reload_zone();
    write_sectors(sectors);
    if (crz_chan_add_defect(
            env.afe.handle, int'(track_position[1]) + DATA_OFFSET + 5000, 128, 1.0
        ) != 0)
      fail("defect not accepted by the channel model");
    read_sectors(0, sectors);
    check_reads(0, sectors, 200000);
  endtask

  task automatic asperity_sync_a();
    set_field(0, 0, 16, 8, 60);
    reload_zone();
    write_sectors(sectors);
    if (crz_chan_add_asperity(
            env.afe.handle, int'(track_position[1]) + SYNC_A_OFFSET - 16, 3.0, 40
        ) != 0)
      fail("asperity not accepted by the channel model");
    read_sectors(0, sectors);
    check_reads(0, sectors, 200000);

    // Check that the asperity took mark A out of the middle sector
    if (model_info.size() < 32)
      fail($sformatf("%0d words of model framing, expected %0d", model_info.size(), 16 * sectors));
    else if (model_info[16+4] >= 0 || model_info[16+5] < 0)
      fail($sformatf("sector 1: model sync A %0d B %0d, expected mark B alone", model_info[16+4],
                     model_info[16+5]));
  endtask

  task automatic sync_late();
    set_field(0, 27, 0, 8, 0);
    set_field(0, 27, 8, 8, 0);
    reload_zone();
    write_sectors(sectors);
    read_sectors(0, sectors);
    check_reads(0, sectors, 200000);
  endtask

  // Mark B at the last position of window A and one past it, with mark A written over, so only
  // mark B can frame either sector
  task automatic sync_late_edge();
    crz_tb_status statuses[$];
    int late = int'(zone_image[0][27][15:8]);
    int last = WINDOW_A_END + late;
    int lead[2];
    crz_result_e want[2] = '{RESULT_GOOD, RESULT_SYNC_MISSED};

    lead[0] = last - MARK_B_END;
    lead[1] = last - MARK_B_END + 1;
    $display("sync late edge: sync_late %0d, window A ends at bit %0d, mark B ends at %0d and %0d",
             late, last, MARK_B_END + lead[0], MARK_B_END + lead[1]);
    mark_a_blank = 1;
    write_sectors(2);
    mark_a_blank = 0;

    // Read each sector from the bit centre with its preamble lead and a gate long enough
    require_good = 0;
    for (int s = 0; s < 2; s++) begin
      gate_hold[s] = (lead[s] + SECTOR_BITS + LANES - 1) / LANES + 4;
      read_sectors(s, 1, -1, 0.0, 0.0, lead[s]);
    end
    check_reads(0, 2, 200000);

    // Check the model's framing against the window rule
    if (model_info.size() != 32) begin
      fail($sformatf("%0d words of model framing, expected 32", model_info.size()));
      return;
    end
    if (model_info[4] != -1 || model_info[5] != last || model_info[3] != last - FRAME_LEAD + 1)
      fail($sformatf("sector 0: model sync A %0d B %0d frame %0d, expected -1, %0d and %0d",
                     model_info[4], model_info[5], model_info[3], last, last - FRAME_LEAD + 1));
    if (model_info[16+4] != -1 || model_info[16+5] != -1 || model_info[16+3] != -1)
      fail($sformatf("sector 1: model sync A %0d B %0d frame %0d, expected no match",
                     model_info[16+4], model_info[16+5], model_info[16+3]));

    // Check the results the window rule gives
    env.status_sink.select(0, statuses);
    foreach (statuses[i]) begin
      $display("sync late edge: sector %0d with mark B at bit %0d reports result %0d", i,
               MARK_B_END + lead[i], statuses[i].status.result);
      if (i < 2 && statuses[i].status.result != want[i])
        fail($sformatf("sector %0d: result %0d, expected %0d", i, statuses[i].status.result,
                       want[i]));
    end
  endtask

  task automatic overrun();
    crz_tb_status statuses[$];
    int overruns = 0;

    require_good = 0;
    never_uncorrectable = 1;
    write_sectors(sectors);
    env.rd_sink.stall_percent = 100;
    read_sectors(0, sectors);
    env.rd_sink.stall_percent = 30;
    check_reads(0, sectors, 300000);
    env.status_sink.select(0, statuses);
    foreach (statuses[i]) if (statuses[i].status.result == RESULT_OVERRUN) overruns++;
    $display("overrun: %0d of %0d sectors reported OVERRUN", overruns, sectors);
    if (overruns == 0) fail("a read data stall over all sectors gave no overrun");
  endtask

  // Hold the read-data port through more gates than the descriptor queue can owe, then read on
  task automatic status_lost();
    crz_tb_status statuses[$];
    logic [31:0] value;
    int stalled;
    int after;
    int lost;
    int kept;

    if (!$value$plusargs("stalled=%d", stalled)) stalled = sectors - 2;
    after = sectors - stalled;
    reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_RD_STATUS_LOST]) fail("RD_STATUS_LOST set before the stall");

    // Stall the port over the first gates
    require_good = 0;
    never_uncorrectable = 1;
    write_sectors(sectors);
    env.rd_sink.stall_percent = 100;
    read_sectors(0, stalled);
    repeat (4000) @(posedge clk);
    lost = crz_read_status_lost(model);
    kept = stalled - lost;
    $display("status lost: %0d gates under the stall, model drops %0d statuses", stalled, lost);
    if (lost <= 0) fail("the model drops no status, so the stall is too short to show the case");

    // Release the port and compare what went out
    env.rd_sink.stall_percent = 0;
    check_reads(0, kept, 400000);
    env.status_sink.select(0, statuses);
    $display("status lost: %0d statuses and %0d packets after the stall", statuses.size(),
             env.rd_sink.packets.size());

    // Check the interrupt cause and the counter
    reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_RD_STATUS_LOST]) fail("RD_STATUS_LOST not set after the drops");
    reg_write(REG_STATS_CTRL, 1);
    repeat (4) @(posedge clk);
    reg_read(REG_STAT_RD_STATUS_LOST, value);
    $display("status lost: STAT_RD_STATUS_LOST reads %0d, model %0d", value, lost);
    if (int'(value) != lost)
      fail($sformatf("STAT_RD_STATUS_LOST reads %0d, expected %0d", value, lost));
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RD_STATUS_LOST);
    reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_RD_STATUS_LOST]) fail("RD_STATUS_LOST did not clear");

    // Read the following sectors without a stall, and expect them good
    clear_reads();
    require_good = 1;
    env.rd_sink.stall_percent = 30;
    read_sectors(stalled, after);
    check_reads(stalled, after, 200000);
    reg_write(REG_STATS_CTRL, 1);
    repeat (4) @(posedge clk);
    reg_read(REG_STAT_RD_STATUS_LOST, value);
    if (value != 0) fail($sformatf("STAT_RD_STATUS_LOST reads %0d after the stall ended", value));
    reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_RD_STATUS_LOST]) fail("RD_STATUS_LOST set again after the stall ended");
  endtask

  // Some first passes fail at the read SNR and the second global iteration converges
  task automatic replay();
    crz_tb_status statuses[$];
    int second = 0;
    logic [31:0] cap_word;

    // Check that zone 0 runs at the caps of the design's reset bank
    cap_word = {
      2'b00,
      reset_caps.cap_second_ext,
      2'b00,
      reset_caps.cap_first_ext,
      2'b00,
      reset_caps.cap_second,
      2'b00,
      reset_caps.cap_first
    };
    $display("replay: reset caps %08h, zone 0 caps %08h", cap_word, zone_image[0][28]);
    if (zone_image[0][28] != cap_word) fail("zone 0 does not run at the reset caps");

    write_sectors(sectors);
    read_sectors(0, sectors);
    check_reads(0, sectors, 400000);
    env.status_sink.select(0, statuses);
    foreach (statuses[i])
      if (statuses[i].status.global_iters == 2 && statuses[i].status.result == RESULT_GOOD)
        second++;
    $display("replay: %0d of %0d sectors good after the second global iteration", second,
             statuses.size());
    if (second == 0) fail("no sector was decoded in the second global iteration");
    check_statistics();
  endtask

  // The first sector replays under extended caps while the two behind it converge
  task automatic extended_caps();
    crz_tb_status statuses[$];

    set_retry(RETRY_EXTENDED);
    write_sectors(3);
    sector_snr[0] = read_snr;
    read_snr = SNR_REF;
    read_sectors(0, 3);
    check_reads(0, 3, 200000);
    env.status_sink.select(0, statuses);
    if (statuses.size() == 3) begin
      if (statuses[0].status.global_iters != 2)
        fail($sformatf("sector 0 used %0d global iterations, expected 2",
                       statuses[0].status.global_iters));
      for (int i = 1; i < 3; i++)
        if (statuses[i].status.result != RESULT_GOOD || statuses[i].status.global_iters != 1)
          fail($sformatf("sector %0d: result %0d after %0d global iterations", i,
                         statuses[i].status.result, statuses[i].status.global_iters));
    end
  endtask

  // Extended caps, forced sync on a sector with both marks destroyed, frozen loops
  task automatic retry_modes();
    write_sectors(3);
    if (crz_chan_add_defect(env.afe.handle, int'(track_position[1]) + SYNC_A_OFFSET, 32, 1.0) != 0 ||
        crz_chan_add_defect(env.afe.handle, int'(track_position[1]) + SYNC_B_OFFSET, 32, 1.0) != 0)
      fail("defect not accepted by the channel model");
    sector_retry[0] = RETRY_EXTENDED;
    sector_retry[1] = RETRY_FORCE_SYNC;
    sector_retry[2] = RETRY_FROZEN;
    read_sectors(0, 3);
    set_retry(RETRY_NORMAL);
    check_reads(0, 3, 200000);
    if (model_info.size() >= 32 && (model_info[16+4] >= 0 || model_info[16+5] >= 0))
      fail("sector 1 matched a sync mark, so the forced frame was not exercised");
  endtask

  // Re-decode of the retained sector while live sectors keep arriving
  task automatic redecode();
    crz_tb_status statuses[$];
    logic [31:0] value;
    int retained_seq;
    int accepted;

    // The re-decode status follows the live ones in the stream, so the live sectors are counted
    // below instead of by position
    require_good = 0;
    control_bits |= 32'(1) << CONTROL_REDECODE_ALLOWED;
    reg_write(REG_CONTROL, control_bits);
    write_sectors(sectors);
    sector_snr[1] = 20.0;
    expect_uncorrectable[1] = 1;
    fork
      read_sectors(0, sectors);
      begin
        // Wait for the uncorrectable status of sector 1
        do begin
          @(posedge clk);
          env.status_sink.select(0, statuses);
        end while (statuses.size() < 2);
        if (!statuses[1].status.retained) fail("sector 1 was not retained");
        retained_seq = int'(statuses[1].status.seq);
        reg_read(REG_RETAIN_STATUS, value);
        $display("redecode: RETAIN_STATUS %08h after sector 1, gate %0d open", value, gate_count);
        if (!value[0] || value[31:16] != 16'(retained_seq))
          fail($sformatf("RETAIN_STATUS %08h, expected sequence %0d retained", value, retained_seq));

        // A wrong sequence number is refused
        reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_REDECODE_REFUSED);
        reg_write(REG_REDECODE, (32'(retained_seq + 7) << 16) | 1);
        if (crz_read_redecode(model, retained_seq + 7, 1, retry_mode, zone_words, 0) != 0)
          fail("the model accepted a re-decode with the wrong sequence number");
        repeat (4) @(posedge clk);
        reg_read(REG_IRQ_STATUS, value);
        if (!value[IRQ_REDECODE_REFUSED]) fail("a re-decode with a wrong sequence was not refused");
        reg_read(REG_RETAIN_STATUS, value);
        if (value[1]) fail("RETAIN_STATUS shows a re-decode after a refused command");

        // The right one runs at the lowest priority, with the extended caps
        reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_REDECODE_REFUSED);
        set_retry(RETRY_EXTENDED);
        foreach (zone_words[w]) zone_words[w] = zone_image[0][w];
        reg_write(REG_REDECODE, (32'(retained_seq) << 16) | 1);
        accepted = crz_read_redecode(model, retained_seq, 1, retry_mode, zone_words, 0);
        if (accepted != 1) fail("the model refused the re-decode");
        reg_read(REG_IRQ_STATUS, value);
        if (value[IRQ_REDECODE_REFUSED]) fail("the re-decode with the retained sequence was refused");
        $display("redecode: command for sequence %0d at clock %0d", retained_seq, env.clock());
      end
    join
    check_reads(0, sectors + 1, 600000);
    env.status_sink.select(0, statuses);
    begin
      int live = 0;
      int again = 0;
      foreach (statuses[i]) begin
        if (statuses[i].status.seq == 16'(retained_seq) && i != 1) again++;
        else if (statuses[i].status.result == RESULT_GOOD) live++;
      end
      $display("redecode: %0d live sectors good, %0d re-decode status", live, again);
      if (again != 1) fail($sformatf("%0d re-decode statuses, expected 1", again));
      if (live != sectors - 1) fail("a live sector was lost or failed during the re-decode");
    end
  endtask

  // Gates that fall inside the postamble, then full sectors that need every slot back
  task automatic postamble_fall();
    crz_tb_status statuses[$];
    int cut = sectors - 2;
    int past[3] = '{6, 14, 22};

    // Each cut gate keeps 6, 14 or 22 postamble bits, so every data bit has been read
    require_good = 0;
    write_sectors(sectors);
    for (int s = 0; s < cut; s++) begin
      gate_hold[s] = (LEAD_CLOCKS * LANES + DATA_OFFSET + DATA_BITS + past[s%3]) / LANES;
      $display("postamble fall: gate of sector %0d held %0d clocks, %0d postamble bits", s,
               gate_hold[s], gate_hold[s] * LANES - LEAD_CLOCKS * LANES - DATA_OFFSET - DATA_BITS);
    end
    read_sectors(0, sectors);
    check_reads(0, sectors, 200000);

    // Cut sectors report GATE_ERROR without data, and the slots come back for the full ones
    env.status_sink.select(0, statuses);
    foreach (statuses[i]) begin
      crz_result_e want = i < cut ? RESULT_GATE_ERROR : RESULT_GOOD;
      if (statuses[i].status.result != want)
        fail($sformatf("sector %0d: result %0d, expected %0d", i, statuses[i].status.result, want));
    end
    $display("postamble fall: %0d statuses, %0d read packets", statuses.size(),
             env.rd_sink.packets.size());
  endtask

  // Two uncorrectable sectors in a row: only the first keeps its samples
  task automatic uncorrectable_pair();
    crz_tb_status statuses[$];
    logic [31:0] value;
    int first_seq;
    int second_seq;
    int model_retain;
    int waited = 0;

    require_good = 0;
    control_bits |= 32'(1) << CONTROL_REDECODE_ALLOWED;
    reg_write(REG_CONTROL, control_bits);

    // A dropout longer than the parity makes sectors 1 and 2 fail whatever the noise, and the
    // sync marks stay clean. With +flag_dropout the front end flags it, so the retained sector
    // carries an erasure range and its re-decode runs an erase pass.
    if ($test$plusargs("flag_dropout")) begin
      set_field(0, 0, 24, 8, 4);
      set_field(0, 1, 0, 5, 24);
      set_field(0, 1, 8, 5, 8);
      reload_zone();
    end
    write_sectors(sectors);
    for (int s = 1; s <= 2; s++) begin
      if (crz_chan_add_defect(env.afe.handle, int'(track_position[s]) + DATA_OFFSET + 5000 * s, 6000, 1.0
          ) != 0)
        fail("defect not accepted by the channel model");
      expect_uncorrectable[s] = 1;
    end
    read_sectors(0, sectors);

    // Wait for every live status
    do begin
      @(posedge clk);
      waited++;
      env.status_sink.select(0, statuses);
    end while (statuses.size() < sectors && waited < 400000);
    if (statuses.size() < sectors) begin
      fail($sformatf("%0d read statuses, expected %0d", statuses.size(), sectors));
      return;
    end
    first_seq = int'(statuses[1].status.seq);
    second_seq = int'(statuses[2].status.seq);
    for (int s = 1; s <= 2; s++)
      if (statuses[s].status.result != RESULT_UNCORRECTABLE)
        fail($sformatf("sector %0d: result %0d, expected UNCORRECTABLE", s,
                       statuses[s].status.result));
    if (!statuses[1].status.retained) fail("sector 1 was not retained");
    if (statuses[2].status.retained) fail("sector 2 reports retained while sector 1 holds the slot");

    // Check the retained state against the model once the model has caught up
    while (model_pending < sectors && waited < 420000) begin
      @(posedge clk);
      waited++;
    end
    reg_read(REG_RETAIN_STATUS, value);
    model_retain = crz_read_retain_status(model);
    $display("uncorrectable pair: RETAIN_STATUS %08h, model %08h, sequences %0d and %0d", value,
             model_retain, first_seq, second_seq);
    if (!value[0] || value[1] || value[31:16] != 16'(first_seq))
      fail($sformatf("RETAIN_STATUS %08h, expected sequence %0d retained and idle", value, first_seq));
    if (value != 32'(model_retain)) fail($sformatf("RETAIN_STATUS %08h, model %08h", value, model_retain));

    // The second sector's samples were not kept, so its re-decode is refused
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_REDECODE_REFUSED);
    reg_write(REG_REDECODE, (32'(second_seq) << 16) | 1);
    if (crz_read_redecode(model, second_seq, 1, retry_mode, zone_words, 0) != 0)
      fail("the model accepted a re-decode of the sector that was not retained");
    repeat (4) @(posedge clk);
    reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_REDECODE_REFUSED]) fail("a re-decode of the sector that was not retained was accepted");

    // Re-decode the retained one
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_REDECODE_REFUSED);
    foreach (zone_words[w]) zone_words[w] = zone_image[0][w];
    reg_write(REG_REDECODE, (32'(first_seq) << 16) | 1);
    if (crz_read_redecode(model, first_seq, 1, retry_mode, zone_words, 0) != 1)
      fail("the model refused the re-decode of the retained sector");
    reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_REDECODE_REFUSED]) fail("the re-decode of the retained sector was refused");
    $display("uncorrectable pair: re-decode of sequence %0d at clock %0d", first_seq, env.clock());
    check_reads(0, sectors + 1, 600000);
    env.status_sink.select(0, statuses);
    if (statuses.size() == sectors + 1) begin
      crz_status_t again = statuses[sectors].status;
      if (again.seq != 16'(first_seq) || !again.retained || again.global_iters != 1)
        fail($sformatf("re-decode status seq %0d retained %0d global iterations %0d", again.seq,
                       again.retained, again.global_iters));
      foreach (statuses[i])
        if ((i == 0 || (i > 2 && i < sectors)) && statuses[i].status.result != RESULT_GOOD)
          fail($sformatf("live sector %0d: result %0d, expected GOOD", i, statuses[i].status.result));
    end

    // After the release nothing is retained and the first sector is refused too
    reg_write(REG_RETAIN_RELEASE, 1);
    repeat (4) @(posedge clk);
    reg_read(REG_RETAIN_STATUS, value);
    $display("uncorrectable pair: RETAIN_STATUS %08h after the release", value);
    if (value[1:0] != 2'b00) fail($sformatf("RETAIN_STATUS %08h after the release", value));
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_REDECODE_REFUSED);
    reg_write(REG_REDECODE, (32'(first_seq) << 16) | 1);
    repeat (4) @(posedge clk);
    reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_REDECODE_REFUSED]) fail("a re-decode after the release was accepted");
    repeat (20000) @(posedge clk);
    env.status_sink.select(0, statuses);
    if (statuses.size() != sectors + 1)
      fail($sformatf("%0d read statuses after the release, expected %0d", statuses.size(),
                     sectors + 1));
  endtask

  // A dropout whose effect spreads past its flagged samples, with and without the pointers
  task automatic erasure_spread();
    int length;

    // Flag only the samples below the dropout threshold, with no guard in the front end
    if (!$value$plusargs("dropout=%d", length)) length = 128;
    set_field(0, 0, 24, 8, 4);
    set_field(0, 1, 0, 5, 24);
    set_field(0, 1, 8, 5, 0);
    reload_zone();
    write_sectors(2);
    $display("dropout of %0d bits in sector 1", length);
    if (crz_chan_add_defect(env.afe.handle, int'(track_position[1]) + DATA_OFFSET + 9000, length, 1.0
        ) != 0)
      fail("defect not accepted by the channel model");
    read_sectors(0, 2);
    check_reads(0, 2, 200000);
    if (model_info.size() >= 32) begin
      $display(
          "erasure pointers: sector 1 with %0d ranges, first pass %0d iterations and final syndrome ok %0d, first pass without the pointers %0d iterations and syndrome ok %0d",
          model_info[16+15], model_info[16+7], model_info[16+1], model_info[16+10],
          model_info[16+11]);
      if (model_info[16+15] == 0) fail("the defect raised no erasure range");
    end
  endtask

  // Every sector fails its first pass; the second pass runs until its stop time
  task automatic deadline();
    crz_tb_status statuses[$];
    int fewest = 64;
    int without = 0;
    int second_budget = (LANES == 8) ? 3 : 4;

    // Drain the read data at full rate, so that only the channel's own budget limits the passes
    env.rd_sink.stall_percent = 0;
    env.status_sink.stall_percent = 0;
    write_sectors(sectors);
    read_sectors(0, sectors);
    check_reads(0, sectors, 600000);
    env.status_sink.select(0, statuses);
    // A second pass that converged was not held to its stop time
    foreach (statuses[i]) begin
      if (statuses[i].status.global_iters != 2) without++;
      else if (statuses[i].status.result != RESULT_GOOD && statuses[i].status.local_iters < fewest)
        fewest = statuses[i].status.local_iters;
    end
    $display("deadline: %0d lanes, fewest second-pass iterations %0d, %0d of %0d sectors without a second pass",
             LANES, fewest, without, statuses.size());
    if (without != 0) fail("a sector that failed its first pass got no second pass");
    if (fewest == 64) fail("no second pass ran until its stop time");
    if (fewest < second_budget)
      fail($sformatf("a second pass got %0d iterations, at least %0d required", fewest,
                     second_budget));
  endtask

  task automatic zone_switch();
    bit failed;

    // Put zone 1 in the table now; the bank is loaded during sector 0
    for (int w = 0; w < ZONE_WORDS; w++) begin
      env.apb.write(REG_ZONE_TABLE + APB_ADDR_W'('h100 + 4 * w), zone_image[1][w], failed);
      if (failed) fail("zone 1 table write reported PSLVERR");
    end
    model_zone(0, 0);
    model_zone(1, 1);
    write_sectors(2);
    fork
      read_sectors(0, 2);
      begin
        logic [31:0] status;
        while (!bus.rd_gate) @(posedge clk);
        env.apb.write(REG_NEXT_ZONE, 32'd1, failed);
        do env.apb.read(REG_ZONE_STATUS, status, failed); while (status[ZONE_STATUS_LOADING]);
        if (bus.rd_gate == 0) fail("zone 1 load finished after sector 0");
      end
    join
    check_reads(0, 2, 200000);
    begin
      crz_tb_status statuses[$];
      env.status_sink.select(0, statuses);
      if (statuses.size() == 2 && (statuses[0].status.zone != 0 || statuses[1].status.zone != 1))
        fail($sformatf(
             "zones %0d and %0d, expected 0 and 1", statuses[0].status.zone, statuses[1].status.zone
             ));
    end
  endtask

  // Write a zone image into the table of another zone
  task automatic write_table(int zone, int image);
    bit failed;
    for (int w = 0; w < ZONE_WORDS; w++) begin
      env.apb.write(REG_ZONE_TABLE + APB_ADDR_W'('h100 * zone + 4 * w), zone_image[image][w], failed);
      if (failed) fail($sformatf("zone %0d table write reported PSLVERR", zone));
    end
  endtask

  // Request a zone and wait until its bank is loaded
  task automatic next_zone(int zone);
    logic [31:0] status;
    bit failed;
    env.apb.write(REG_NEXT_ZONE, 32'(zone), failed);
    if (failed) fail("NEXT_ZONE write reported PSLVERR");
    do env.apb.read(REG_ZONE_STATUS, status, failed); while (status[ZONE_STATUS_LOADING]);
  endtask

  // Sector 0 needs a replay, and bank 0 is reloaded for sector 2 before that replay runs. Zone 0
  // is rewritten while sector 0 still reads it, with the target, predictors and equalizer of
  // zone 1 and a second-pass cap of 1, so a replay or second pass that took its parameters from
  // the bank instead of its own context would differ from the model.
  task automatic zone_switch_replay();
    crz_tb_status statuses[$];
    longint fall_before_reload = -1;
    longint reloaded = -1;
    int cap_first = int'(zone_image[0][28][5:0]);

    foreach (zone_image[1][w]) zone_image[2][w] = zone_image[1][w];
    set_field(2, 28, 8, 6, 1);
    write_table(1, 1);
    model_zone(0, 0);
    model_zone(1, 1);
    sector_snr[0] = 20.0;
    write_sectors(3);
    fork
      read_sectors(0, 3);
      begin
        // Load zone 1 for sector 1, then rewrite zone 0 under sector 0
        while (!bus.rd_gate) @(posedge clk);
        next_zone(1);
        write_table(0, 2);
        $display("zone switch: zone 1 loaded and zone 0 rewritten by clock %0d, gate %0d open",
                 env.clock(), gate_count - 1);
        if (!bus.rd_gate || gate_count != 1) fail("zone 0 was not rewritten during sector 0");

        // Reload bank 0 with the new zone 0 once sector 1 has taken bank 1
        while (gate_count < 2) @(posedge clk);
        fall_before_reload = gate_fall_clock;
        repeat (200) @(posedge clk);
        foreach (zone_words[w]) zone_words[w] = zone_image[2][w];
        void'(crz_read_set_zone(model, 0, zone_words, 0));
        next_zone(0);
        reloaded = env.clock();
        $display("zone switch: bank 0 reloaded at clock %0d, %0d clocks after sector 0's gate fell",
                 reloaded, reloaded - fall_before_reload);
        if (!bus.rd_gate || gate_count != 2) fail("bank 0 was not reloaded during sector 1");
      end
    join
    check_reads(0, 3, 400000);

    // A replay needs a first pass that ran to its cap, which ends at least cap x 442 clocks
    // after the sector's LLRs, so after its gate fell
    if (reloaded < 0 || reloaded - fall_before_reload >= longint'(cap_first * 442))
      fail($sformatf("bank 0 reloaded %0d clocks after sector 0's gate, not before its replay",
                     reloaded - fall_before_reload));
    env.status_sink.select(0, statuses);
    if (statuses.size() == 3) begin
      $display("zone switch: zones %0d %0d %0d, sector 0 after %0d global iterations",
               statuses[0].status.zone, statuses[1].status.zone, statuses[2].status.zone,
               statuses[0].status.global_iters);
      if (statuses[0].status.zone != 0 || statuses[1].status.zone != 1 ||
          statuses[2].status.zone != 0)
        fail("zones of the three sectors are not 0, 1 and 0");
      if (statuses[0].status.global_iters != 2) fail("sector 0 was not replayed");
    end
  endtask

  // Read gate that rises in the first clock after a hard reset, on the reset values of the banks
  task automatic reset_first_gate();
    crz_tb_status statuses[$];
    int unsigned defaults[64];
    longint start_clock;
    longint release_clock;
    real target;

    write_sectors(1);
    require_good = 0;
    crz_model_zone_defaults(defaults);
    for (int b = 0; b < 2; b++) void'(crz_read_set_zone(model, b, defaults, 0));

    // Hold rst_n low until the gate's first sample is due
    start_clock = env.clock() + 20;
    env.afe.align(start_clock, real'(track_position[0] - longint'(LEAD_CLOCKS * LANES) - 10 * LANES));
    @(negedge clk);
    bus.rst_n = 0;
    gate_count = 0;
    target = real'(track_position[0] - longint'(LEAD_CLOCKS * LANES)) + 0.5 - real'(LANES) / 2.0;
    do @(posedge clk); while (env.clock() < start_clock || crz_chan_next_instant(env.afe.handle) < target);

    // Release rst_n and raise the gate at the same edge
    @(negedge clk);
    bus.rst_n = 1;
    bus.rd_gate = 1;
    release_clock = env.clock() + 1;
    $display("reset first gate: rst_n and rd_gate high from clock %0d", release_clock);
    repeat (READ_HOLD) @(negedge clk);
    bus.rd_gate = 0;

    check_reads(0, 1, 200000);
    env.status_sink.select(0, statuses);
    if (statuses.size() == 1) begin
      $display("reset first gate: seq %0d result %0d", statuses[0].status.seq,
               statuses[0].status.result);
      if (statuses[0].status.seq != 0)
        fail($sformatf("first gate after reset has seq %0d", statuses[0].status.seq));
    end
  endtask

  task automatic hard_reset();
    crz_tb_status statuses[$];
    int unsigned status_words[2];
    int unsigned want_words[1024];
    int info[16];
    int reported;
    int decoded = 0;
    int next_sector;
    int unsigned cut_words[$];
    logic [31:0] zone_status;
    bit failed;

    write_sectors(sectors);

    // Reset in the middle of the last sector, with the earlier ones still decoding. The inner
    // fork keeps disable fork away from the environment's own threads.
    fork
      begin
        fork
          read_sectors(0, sectors);
          begin
            int waited = 0;
            while (gate_count < sectors || !bus.rd_gate) @(posedge clk);

            // Wait for a read packet that is half sent, within the first half of the gate
            while (env.rd_sink.current.words.size() < SECTOR_WORDS / 2 && waited < SECTOR_CLOCKS / 2) begin
              @(posedge clk);
              waited++;
            end
            @(negedge clk);
            bus.rst_n = 0;
          end
        join_any
        disable fork;
      end
    join
    bus.rd_gate = 0;
    env.status_sink.select(0, statuses);
    reported = statuses.size();

    // Every port is idle from the clock after rst_n is sampled low
    repeat (8) begin
      @(negedge clk);
      if (bus.m_axis_rd_tvalid || bus.m_axis_st_tvalid)
        fail($sformatf("rd_tvalid %0d st_tvalid %0d during the reset", bus.m_axis_rd_tvalid,
                       bus.m_axis_st_tvalid));
    end

    // The controller's end of the links is reset too, so a packet cut by rst_n is dropped there
    cut_words = env.rd_sink.current.words;
    env.rd_sink.current = new();
    foreach (statuses[i])
      if (statuses[i].status.result == RESULT_GOOD || statuses[i].status.result == RESULT_UNCORRECTABLE)
        decoded++;
    $display("reset: %0d statuses, %0d complete read packets, %0d words of a cut packet", reported,
             env.rd_sink.packets.size(), cut_words.size());
    if (cut_words.size() == 0) fail("the reset did not land in a read packet");

    // A packet that completed before the reset but lost its status to it belongs to the next gate
    next_sector = reported;
    if (env.rd_sink.packets.size() == decoded + 1) begin
      crz_tb_packet orphan = env.rd_sink.packets[decoded];
      int bad = orphan.words.size() == SECTOR_WORDS && next_sector < written.size() ? 0 : 1;
      for (int w = 0; bad == 0 && w < SECTOR_WORDS; w++)
        if (orphan.words[w] != written[next_sector].words[w]) bad = 1;
      if (bad != 0)
        fail($sformatf("read packet without a status is not the data of sector %0d", next_sector));
      else $display("reset: the packet of sector %0d completed and its status was cut", next_sector);
      void'(env.rd_sink.packets.pop_back());
      next_sector++;
    end else if (env.rd_sink.packets.size() != decoded) begin
      fail($sformatf("%0d read packets for %0d decoded statuses before the reset",
                     env.rd_sink.packets.size(), decoded));
    end

    // The cut packet carries the next sector's own words as far as it got
    foreach (cut_words[w]) begin
      if (next_sector >= written.size() || cut_words[w] != written[next_sector].words[w]) begin
        fail($sformatf("cut packet word %0d: %08h, not the data of sector %0d", w, cut_words[w],
                       next_sector));
        break;
      end
    end

    // APB setup phase in the first clock after reset
    bus.rst_n = 1;
    bus.psel = 1;
    bus.penable = 0;
    bus.pwrite = 0;
    bus.paddr = REG_ZONE_STATUS;
    bus.pstrb = 4'hF;
    @(negedge clk);
    bus.penable = 1;
    do @(posedge clk); while (!bus.pready);
    zone_status = bus.prdata;
    if (bus.pslverr) fail("APB read in the first clock after reset gave PSLVERR");
    if (zone_status[ZONE_STATUS_LOADING] || zone_status[5])
      fail($sformatf("ZONE_STATUS %08h after reset", zone_status));
    @(negedge clk);
    env.apb.idle();
    $display("reset: %0d read statuses before reset, ZONE_STATUS %08h in the first access",
             reported, zone_status);

    // Nothing of the lost sectors may come out
    repeat (2000) @(posedge clk);
    env.status_sink.select(0, statuses);
    if (statuses.size() != reported)
      fail($sformatf("%0d statuses after the reset", statuses.size() - reported));
    if (env.rd_sink.current.words.size() != 0 || env.rd_sink.packets.size() != decoded)
      fail($sformatf("%0d read words after the reset", env.rd_sink.current.words.size()));

    // Check what came out before the reset and drop the rest of the model's queue
    check_reads(0, reported, 10);
    while (crz_read_next(model, status_words, want_words, info) == 1);

    // A normal sector after the reset numbers its gate from 0
    env.rd_sink.packets.delete();
    env.rd_sink.current = new();
    env.status_sink.statuses.delete();
    gate_count = 0;
    reload_zone();
    if (control_bits != '0) reg_write(REG_CONTROL, control_bits);
    read_sectors(0, 1);
    check_reads(0, 1, 100000);
    env.status_sink.select(0, statuses);
    if (statuses.size() == 1 && statuses[0].status.seq != 0)
      fail($sformatf("first sector after reset has seq %0d", statuses[0].status.seq));
  endtask

  // Gate sample of the preamble start for corner n, alternately half a clock early and late
  function automatic int corner_start(int n);
    return n % 2 == 0 ? LEAD_CLOCKS * LANES - LANES / 2 : LEAD_CLOCKS * LANES + LANES / 2 - 1;
  endfunction

  // Acquisition sweep over frequency offset, gain error and initial phase
  task automatic acquisition();
    string sweep;
    real ppm_points[$];
    real gain_points[$];
    real offset_points[$];
    real worst_phase = 0.0;
    int misses = 0;
    int points = 0;
    real worst = 0.0;
    bit good;

    if (!$value$plusargs("sweep=%s", sweep)) sweep = "corners";
    if (sweep == "swing") begin
      gain_swing(1);
      return;
    end
    if (sweep == "full") begin
      ppm_points = '{-1000.0, -500.0, 0.0, 500.0, 1000.0};
      gain_points = '{-6.0, 0.0, 6.0};
      offset_points = '{0.0, 0.25, -0.45};
    end else begin
      ppm_points = '{-1000.0, 1000.0};
      gain_points = '{-6.0, 6.0};
      offset_points = '{0.3};
    end
    write_sectors(1);

    foreach (ppm_points[p])
    foreach (gain_points[g])
    foreach (offset_points[o]) begin
      string name = $sformatf(
          "%0d lanes, %0.0f ppm, %0.0f dB, initial phase %0.2f T",
          LANES,
          ppm_points[p],
          gain_points[g],
          offset_points[o]
      );
      set_offsets(ppm_points[p], gain_points[g], read_offset);
      gain_error_db = gain_points[g];

      // Start the corner preambles half a clock early or late, where the gain load has least room
      if (sweep == "full") read_point(0, name, good, offset_points[o]);
      else read_point(0, name, good, offset_points[o], corner_start(points));
      points++;
      if (jitter_rms > worst) worst = jitter_rms;
      if (!good || !gain_locked || !phase_locked || slipped || !(jitter_rms < JITTER_TARGET)) begin
        misses++;
        fail($sformatf("point %s missed", name));
      end
      $display("acq row | %0d | %0.0f | %0.0f | %0.2f | %s | %s | %0.2f | %s", LANES, ppm_points[p],
               gain_points[g], offset_points[o], gain_locked ? "yes" : "no",
               phase_locked ? "yes" : "no", 100.0 * jitter_rms,
               good ? (slipped ? "good, slipped" : "good") : "failed");
    end
    if (sweep != "full") gain_step();
    check_loop_registers();
    $display("acquisition: %0d points, %0d missed, worst jitter %0.2f %% T RMS", points, misses,
             100.0 * worst);
  endtask

  // Three back-to-back sectors at +1000 ppm read at -6, +6 and -6 dB, so the second acquires
  // after a step up and the third after a step down. Each gate is checked on its own.
  task automatic gain_step();
    real step_db[3] = '{-6.0, 6.0, -6.0};
    int errors_before;
    bit each_gate = check_each_gate;

    write_sectors(3);
    set_offsets(1000.0, step_db[0], read_offset);
    foreach (step_db[i]) sector_gain[1+i] = step_db[i];
    clear_reads();
    errors_before = errors;
    check_each_gate = 1;
    read_sectors(1, 3);
    check_each_gate = each_gate;
    check_reads(1, 3, 400000);
    sector_gain.delete();
    $display("gain step: %0d lanes, +1000 ppm, sectors at -6, +6 and -6 dB back to back: %s",
             LANES, errors == errors_before ? "every gate locked and decoded" : "FAILED");
  endtask

  // Put the ideal PR4 channel (pr4 set) or the Lorentzian with the loaded reference zone in place
  task automatic swing_channel(bit pr4);
    int target[3] = '{3, 0, -3};
    string name = pr4 ? "PR4" : "Lorentzian";

    if (pr4) begin
      if (crz_model_design_zone_pr4(PR4_ADC_SCALE, seed, zone_words) < 0)
        fail("PR4 zone design failed");
      env.afe.set("shape", 2.0);
      env.afe.set("adc_scale", PR4_ADC_SCALE);
      env.afe.set("noise_rms", PR4_NOISE_CODES / PR4_ADC_SCALE);
    end else begin
      if (crz_model_design_zone_loaded(USER_DENSITY, SNR_REF, target, seed, zone_words) < 0)
        fail("loaded zone design failed");
      env.afe.set("shape", 0.0);
      env.afe.set("adc_scale", 16.0);
      env.afe.set("noise_rms", 0.0);
    end
    foreach (zone_words[w]) zone_image[0][w] = zone_words[w];
    reload_zone();
    gain_default = int'(zone_image[0][14][7:0]);
    $display("gain swing: %s channel, gain_default %0d, acq_level %0d", name, gain_default,
             zone_image[0][14][28:16]);
  endtask

  // Signed number with its sign written out
  function automatic string signed_real(real value, int digits);
    return {value >= 0.0 ? "+" : "", $sformatf($sformatf("%%0.%0df", digits), value)};
  endfunction

  // Read sector s at a gain error with the gate lead bits before its preamble, and check its lock
  task automatic swing_read(string channel, int s, real offset_ppm, real gain_db, real phase,
                            int lead);
    string name;
    int errors_before = errors;

    // Drop whole bits of earlier preamble slides, so that the gate follows the new alignment
    read_offset -= $floor(read_offset + 0.5);
    set_offsets(offset_ppm, gain_db, read_offset);
    gain_error_db = gain_db;
    read_sectors(s, 1, -1, 0.0, phase, lead);
    name = $sformatf("%s, %0d lanes, %0.0f ppm, %s dB, initial phase %0.3f T, gate %0d bits early, gap %0d clocks",
                     channel, LANES, offset_ppm, signed_real(gain_db, 0), phase, lead,
                     gate_rise_clock - gate_fall_before);
    $display("swing row | %s | %0d | %0.0f | %s | %0.3f | %0d | %0d | %s | %s | %s | %s | %0.2f | %s",
             channel, LANES, offset_ppm, signed_real(gain_db, 0), phase, lead,
             gate_rise_clock - gate_fall_before, signed_real(lock_gain_error, 2),
             gain_locked ? "yes" : "no", signed_real(lock_phase_error, 3),
             phase_locked ? "yes" : "no", 100.0 * jitter_rms,
             errors == errors_before ? "locked" : "missed");
    if (errors != errors_before) fail($sformatf("point %s missed", name));
  endtask

  // Read a +6 dB sector, then a -6 dB one after an idle gap of SWING_GAP clocks
  task automatic swing_pair(string channel, int s, real offset_ppm, real phase_up,
                            int lead_up, real phase_down, int lead_down);
    gate_fall_before = gate_fall_clock;
    swing_read(channel, s, offset_ppm, 6.0, phase_up, lead_up);

    // Call the read so that its gate rises SWING_GAP clocks after the last one fell
    gate_fall_before = gate_fall_clock;
    while (env.clock() < gate_fall_clock + SWING_GAP - 29) @(posedge clk);
    swing_read(channel, s + 1, offset_ppm, -6.0, phase_down, lead_down);
  endtask

  // Sectors alternating +6 and -6 dB on the ideal PR4 channel and the loaded Lorentzian, each
  // -6 dB sector after a +6 dB one and an idle gap. The test reads fixed points where the
  // clipped coarse window reads high, and the sweep random phases, gate leads and offsets.
  task automatic gain_swing(bit full);
    real up_phase[3] = '{0.32, -0.29, 0.27};
    real down_phase[3] = '{-0.20, 0.10, -0.30};
    int up_lead[3] = '{10, 19, 21};
    int down_lead[3] = '{24, 4, 10};
    real pair_ppm[3] = '{-1000.0, 1000.0, -1000.0};
    int pairs = 2 * SWING_PAIRS;
    int sector = 0;

    // The sweep reads the same two sectors in every pair, because the track holds about 100
    check_each_gate = 1;
    write_sectors(full ? 2 : 6);
    for (int pr4 = 1; pr4 >= 0; pr4--) begin
      string channel = pr4 ? "PR4" : "Lorentzian";
      int first = sector;

      swing_channel(pr4);
      clear_reads();
      if (full) begin
        for (int n = 0; n < pairs; n++) begin
          swing_pair(channel, 0, n < SWING_PAIRS ? -1000.0 : 1000.0,
                     real'($urandom_range(999)) / 1000.0 - 0.5, $urandom_range(SWING_LEAD_MAX),
                     real'($urandom_range(999)) / 1000.0 - 0.5, $urandom_range(SWING_LEAD_MAX));
          sector += 2;
        end
      end else begin
        for (int n = pr4 ? 0 : 2; n < (pr4 ? 2 : 3); n++) begin
          swing_pair(channel, sector, pair_ppm[n], up_phase[n], up_lead[n], down_phase[n],
                     down_lead[n]);
          sector += 2;
        end
      end
      check_reads(full ? 0 : first, sector - first, 400000);
    end
    $display("gain swing: %0d lanes, %0d sectors read", LANES, sector);
  endtask

  function automatic string channel_name(int channel);
    string names[4] = '{"Lorentzian", "PR4", "reference", "narrow Lorentzian"};
    return names[channel];
  endfunction

  // Put the narrow Lorentzian in place with its zone and its gain values by the zone gain rule
  task automatic narrow_channel();
    if (crz_model_narrow_channel(env.afe.handle, seed, zone_words, narrow_adc_scale) != 0)
      fail("narrow Lorentzian channel refused or its zone does not hold t4");
    foreach (zone_words[w]) zone_image[0][w] = zone_words[w];
    reload_zone();
    gain_default = int'(zone_image[0][14][7:0]);
    $display("narrow Lorentzian: gain_default %0d, acq_level %0d, acq_ripple %0d", gain_default,
             zone_image[0][14][28:16], zone_image[0][14][31:29]);
  endtask

  // Put channel 0 (Lorentzian with the loaded zone), 1 (ideal PR4), 2 (reference) or 3 (narrow
  // Lorentzian) in place
  task automatic select_channel(int channel);
    env.afe.set("user_density", USER_DENSITY);
    if (channel == NARROW) narrow_channel();
    else if (channel == 2) begin
      zone_image[0] = reference_zone;
      reload_zone();
      env.afe.set("shape", 0.0);
      env.afe.set("adc_scale", ADC_SCALE);
      env.afe.set("noise_rms", 0.0);
      gain_default = int'(zone_image[0][14][7:0]);
    end else swing_channel(channel == 1);
  endtask

  // Print the sampling offset every 16 bits through the preamble of sector s and the gate clock
  // of the first gain step, from the last gate
  function automatic void preamble_offsets(int s);
    string text = "";
    int next_bit = 0;
    int step_clock = -1;

    foreach (gate_instant[k]) begin
      longint offset = longint'($floor(gate_instant[k])) - track_position[s];
      if (offset >= next_bit && next_bit <= PREAMBLE_BITS) begin
        text = {text, $sformatf(" %0d:%s", offset,
                                signed_real(crz_chan_timing_error(gate_instant[k]), 3))};
        next_bit = int'(offset) + 16;
      end
    end
    foreach (gate_gain[k]) if (step_clock < 0 && gate_gain[k] != gate_gain[0]) step_clock = k;
    $display("preamble offsets of sector %0d (bit:T):%s, first gain step on the samples of gate clock %0d",
             s, text, step_clock);
  endfunction

  // Sectors at a gain corner read with the first gate sample at a fixed sampling phase. +gain_point
  // gives the points, separated by semicolons, each as channel (0 Lorentzian with the loaded zone,
  // 1 PR4, 2 the reference channel and zone, 3 the narrow Lorentzian), gain error in dB, ppm,
  // initial phase and the gate sample of the preamble start.
  task automatic gain_phase();
    string text;
    text_list_t items;
    int point_channel[$];
    real point_gain[$];
    real point_ppm[$];
    real point_phase[$];
    int point_lead[$];
    int channel_code;
    int lead;
    real gain_db;
    real ppm_value;
    real phase;
    int channel = -1;

    // Read the points
    if (!$value$plusargs("gain_point=%s", text)) text = "";
    items = split_list(text);
    foreach (items[n]) begin
      if ($sscanf(items[n], "%d,%f,%f,%f,%d", channel_code, gain_db, ppm_value, phase, lead) != 5
          || channel_code < 0 || channel_code > NARROW)
        fail($sformatf("+gain_point: %s is not channel,gain,ppm,phase,lead", items[n]));
      else begin
        point_channel.push_back(channel_code);
        point_gain.push_back(gain_db);
        point_ppm.push_back(ppm_value);
        point_phase.push_back(phase);
        point_lead.push_back(lead);
      end
    end
    if (point_channel.size() == 0) fail("no gain point to read");

    // Read each point as its own sector, switching the channel when it changes
    check_each_gate = 1;
    write_sectors(point_channel.size());
    foreach (point_channel[n]) begin
      if (point_channel[n] != channel) select_channel(point_channel[n]);
      channel = point_channel[n];
      clear_reads();
      gate_fall_before = gate_fall_clock;

      // Keep the gate open to the end of the postamble for a long lead
      if ((point_lead[n] + SECTOR_BITS + LANES - 1) / LANES + 4 > READ_HOLD)
        gate_hold[n] = (point_lead[n] + SECTOR_BITS + LANES - 1) / LANES + 4;
      swing_read(channel_name(channel), n, point_ppm[n], point_gain[n], point_phase[n], point_lead[n]);
      preamble_offsets(n);
      check_reads(n, 1, 400000);
    end
    gate_hold.delete();
    $display("gain phase: %0d lanes, %0d sectors read", LANES, point_channel.size());
  endtask

  // Longest zero run of the modulation code at +1000 and -1000 ppm
  task automatic k_run();
    int unsigned best_word = 0;
    int unsigned half = 0;
    int best_zeros = -1;
    int k;
    int mtr;
    int i_run;
    byte unsigned nrz[SECTOR_BITS];
    real k_ppm[2] = '{1000.0, -1000.0};
    bit good;

    // Find the codeword with the most leading plus trailing zeros, so every boundary between two
    // copies holds the longest run that the code allows
    for (int unsigned w = 0; w < 65536; w++) begin
      int unsigned code = crz_wr_mod_encode(w);
      int lead = 0;
      int trail = 0;
      while (lead < MOD_OUT_W && !code[MOD_OUT_W-1-lead]) lead++;
      while (trail < MOD_OUT_W && !code[trail]) trail++;
      if (lead + trail > best_zeros) begin
        best_zeros = lead + trail;
        best_word = w;
      end
    end

    // Place the user word in every 16-bit slot, first bit of the stream as its bit 15
    for (int i = 0; i < 16; i++) half[i] = best_word[15-i];
    payload.delete();
    for (int w = 0; w < SECTOR_WORDS; w++) payload.push_back({half[15:0], half[15:0]});
    $display("k run: user word %04h, codeword %05h, %0d zeros across each boundary", best_word,
             crz_wr_mod_encode(best_word), best_zeros);
    write_sectors(1);
    payload.delete();

    // Confirm the longest run on the written data field
    foreach (nrz[j]) nrz[j] = env.wr_monitor.sectors[$].nrz[j];
    crz_wr_stream_runs(nrz, k, mtr, i_run);
    $display("k run: written data field k %0d MTR %0d I %0d", k, mtr, i_run);
    if (k < best_zeros) fail($sformatf("written k %0d, below the %0d of the code", k, best_zeros));

    foreach (k_ppm[p]) begin
      set_offsets(k_ppm[p], gain_error_db, read_offset);
      read_point(0, $sformatf("k run at %0.0f ppm", k_ppm[p]), good);
      check_timing($sformatf("k run at %0.0f ppm", k_ppm[p]));
      if (!good) fail($sformatf("sector not good at %0.0f ppm", k_ppm[p]));
    end
  endtask

  // One sector at +1000 ppm and one at -1000 ppm, each a cold start, with no slip
  task automatic slips();
    real slip_ppm[2] = '{1000.0, -1000.0};
    bit good;

    write_sectors(2);
    foreach (slip_ppm[p]) begin
      set_offsets(slip_ppm[p], gain_error_db, read_offset);
      read_point(p, $sformatf("sector %0d at %0.0f ppm", p, slip_ppm[p]), good);
      check_timing($sformatf("sector %0d at %0.0f ppm", p, slip_ppm[p]));
      if (!good) fail($sformatf("sector not good at %0.0f ppm", slip_ppm[p]));
    end
  endtask

  // Thermal asperity in sector 0 and a 128-bit dropout in sector 1, mid-sector
  task automatic defect_timing();
    int asperity_at;
    int dropout_at;
    real rms;
    bit good;

    set_field(0, 0, 16, 8, 60);
    set_field(0, 0, 24, 8, 4);
    set_field(0, 1, 0, 5, 24);
    set_field(0, 1, 8, 5, 8);
    reload_zone();
    write_sectors(2);
    asperity_at = int'(track_position[0]) + DATA_OFFSET + 12000;
    dropout_at = int'(track_position[1]) + DATA_OFFSET + 20000;
    if (crz_chan_add_asperity(env.afe.handle, asperity_at, 3.0, 40) != 0)
      fail("asperity not accepted by the channel model");
    if (crz_chan_add_defect(env.afe.handle, dropout_at, 128, 1.0) != 0)
      fail("defect not accepted by the channel model");

    // The asperity baseline has decayed below 0.02 after five decay lengths
    read_point(0, "asperity at 1000 ppm", good);
    rms = span_rms(asperity_at + 232, asperity_at + 487);
    $display("asperity: timing error %0.2f %% T RMS over the 256 bits after it", 100.0 * rms);
    if (!good || slipped || rms > JITTER_TARGET) fail("asperity: decode, slip or phase after it");

    read_point(1, "dropout at 1000 ppm", good);
    rms = span_rms(dropout_at + 160, dropout_at + 415);
    $display("dropout: timing error %0.2f %% T RMS over the 256 bits after it", 100.0 * rms);
    if (!good || slipped || rms > JITTER_TARGET) fail("dropout: decode, slip or phase after it");
  endtask

  // Asperity inside the preamble; acquisition has to use the clean samples
  task automatic asperity_preamble();
    bit good;

    set_field(0, 0, 16, 8, 60);
    reload_zone();
    write_sectors(1);
    if (crz_chan_add_asperity(env.afe.handle, int'(track_position[0]) + 24, 3.0, 16) != 0)
      fail("asperity not accepted by the channel model");
    read_point(0, "asperity in the preamble", good);
    if (!good || slipped) fail("asperity in the preamble: decode or slip");
    if (!phase_locked || !gain_locked) $display("asperity in the preamble: not locked at its end");
  endtask

  // Status result by name, as the model sweep prints it
  function automatic string result_name(int result);
    case (result)
      int'(RESULT_GOOD): return "GOOD";
      int'(RESULT_UNCORRECTABLE): return "UNCORRECTABLE";
      int'(RESULT_SYNC_MISSED): return "SYNC_MISSED";
      int'(RESULT_OVERRUN): return "OVERRUN";
      int'(RESULT_GATE_ERROR): return "GATE_ERROR";
      int'(RESULT_ABORTED): return "ABORTED";
      default: return "OTHER";
    endcase
  endfunction

  // Put a channel in place when asked, detect the defects as the zone of the filed case does, and
  // give the channel level of an asperity of 30 codes at gain_default
  task automatic defect_zone(int channel, bit change, output real level);
    real scale = channel == 0 ? LOADED_THRESHOLD_SCALE : 1.0;
    real adc_scale;
    int ta_threshold = int'($floor(DEFECT_TA_THRESHOLD * scale + 0.5));
    int dropout_threshold = int'($floor(DEFECT_DROPOUT_THRESHOLD * scale + 0.5));

    if (change) select_channel(channel);
    adc_scale = channel == 1 ? PR4_ADC_SCALE : channel == NARROW ? narrow_adc_scale : ADC_SCALE;
    set_field(0, 0, 16, 8, ta_threshold);
    set_field(0, 0, 24, 8, dropout_threshold);
    set_field(0, 1, 0, 5, 24);
    set_field(0, 1, 8, 5, 8);
    reload_zone();
    level = DEFECT_ASPERITY_CODES / (adc_scale * $pow(10.0, real'(gain_default - 128) / 200.0));
    $display("preamble defects: %s channel, ta_threshold %0d, dropout_threshold %0d, asperity level %0.3f",
             channel_name(channel), ta_threshold, dropout_threshold, level);
  endtask

  // A 128-bit dropout or asperity that starts on any preamble bit, with the gate opening 0 to 32
  // bits before the preamble. With an early start the preamble left on either side is too short
  // for a window, so the sector must acquire on the gap field, and the last starts end in mark A
  // or the gap field. Lock and drift are taken at the end of the gap field. The points sweep
  // reads a few hard cases, or the one that +defect_point gives, and the full sweep every start,
  // lead, kind and offset. With +defect_stride it takes every stride-th point, and with
  // +defect_part and +defect_parts every parts-th of those, so that runs side by side share them.
  // +defect_channel picks the channel as +gain_point does (2, the reference, when not given), and
  // a point of six fields gives its own channel first.
  task automatic preamble_defect();
    string sweep;
    string kinds[3] = '{"dropout", "asperity", "no defect"};
    real sweep_ppm[2] = '{-1000.0, 1000.0};
    int sweep_channel;
    int channel = -1;
    int fields;
    int step_clock;
    int point_channel[$];
    int point_kind[$];
    int point_start[$];
    int point_lead[$];
    real point_ppm[$];
    real point_phase[$];
    string text;
    text_list_t items;
    int kind;
    int start;
    int lead;
    real ppm_value;
    real phase_value;
    real level;
    int stride;
    int part;
    int parts;
    logic [31:0] freq;
    bit failed;
    crz_tb_status statuses[$];
    string result;
    int points = 0;
    int misses = 0;
    int index = 0;
    real worst = 0.0;
    bit good;
    int info_before;
    int sync_a;
    int sync_b;
    int frame;
    int written_frame;
    bit data_right;
    string data_note;

    if (!$value$plusargs("sweep=%s", sweep)) sweep = "points";
    if (!$value$plusargs("defect_stride=%d", stride) || stride < 1) stride = 1;
    if (!$value$plusargs("defect_parts=%d", parts) || parts < 1) parts = 1;
    if (!$value$plusargs("defect_part=%d", part) || part < 0 || part >= parts) part = 0;
    if (!$value$plusargs("defect_channel=%d", sweep_channel)) sweep_channel = 2;
    if (sweep_channel < 0 || sweep_channel > NARROW) begin
      fail($sformatf("+defect_channel=%0d is not 0 to %0d", sweep_channel, NARROW));
      sweep_channel = 2;
    end

    // List the points to read, each with a random initial phase in the full sweep
    if (sweep == "full") begin
      for (kind = 0; kind < 2; kind++)
      for (start = 0; start <= DEFECT_LAST_START; start++)
      for (lead = 0; lead <= DEFECT_LAST_LEAD; lead++)
      for (int p = 0; p < 2; p++) begin
        real drawn;

        // Draw the phase of every point, so that it depends on its place in the grid alone
        drawn = real'($urandom_range(999)) / 1000.0 - 0.5;
        index++;
        if ((index - 1) % stride != 0 || (index - 1) / stride % parts != part) continue;
        point_channel.push_back(sweep_channel);
        point_kind.push_back(kind);
        point_start.push_back(start);
        point_lead.push_back(lead);
        point_ppm.push_back(sweep_ppm[p]);
        point_phase.push_back(drawn);
      end
    end else if ($value$plusargs("defect_point=%s", text)) begin
      // Points separated by semicolons, each as kind (0 dropout, 1 asperity, 2 none), start,
      // lead, ppm and initial phase, after the channel when the point has six fields
      items = split_list(text);
      foreach (items[n]) begin
        int read_fields;

        fields = 1;
        for (int i = 0; i < items[n].len(); i++) if (items[n][i] == ",") fields++;
        if (fields == 6)
          read_fields = $sscanf(items[n], "%d,%d,%d,%d,%f,%f", channel, kind, start, lead,
                                ppm_value, phase_value) - 1;
        else begin
          channel = sweep_channel;
          read_fields = $sscanf(items[n], "%d,%d,%d,%f,%f", kind, start, lead, ppm_value,
                                phase_value);
        end
        if (read_fields != 5 || channel < 0 || channel > NARROW || kind < 0 || kind > 2)
          fail($sformatf("+defect_point: %s is not [channel,]kind,start,lead,ppm,phase", items[n]));
        else begin
          point_channel.push_back(channel);
          point_kind.push_back(kind);
          point_start.push_back(start);
          point_lead.push_back(lead);
          point_ppm.push_back(ppm_value);
          point_phase.push_back(phase_value);
        end
      end
    end
    if (point_kind.size() == 0) begin
      fail("no defect point to read");
      return;
    end

    // Start on the reference channel as set up, or put the first point's channel in place
    channel = point_channel[0];
    defect_zone(channel, channel != 2, level);
    write_sectors(1);

    foreach (point_kind[n]) begin
      real phase = point_phase[n];
      int at = int'(track_position[0]) + point_start[n];
      string name;

      if (point_channel[n] != channel) begin
        channel = point_channel[n];
        defect_zone(channel, 1, level);
      end
      name = $sformatf(
          "%0d lanes, %s channel, %s at preamble bit %0d, gate %0d bits early, %0.0f ppm, initial phase %0.3f T",
          LANES,
          channel_name(channel),
          kinds[point_kind[n]],
          point_start[n],
          point_lead[n],
          point_ppm[n],
          phase
      );

      // Place a dropout, or a flat asperity of 30 codes at gain_default from two long decays
      crz_chan_clear_events(env.afe.handle);
      if (point_kind[n] == 0) begin
        if (crz_chan_add_defect(env.afe.handle, at, DEFECT_BITS, 1.0) != 0)
          fail("defect not accepted by the channel model");
      end else if (point_kind[n] == 1) begin
        if (crz_chan_add_asperity(env.afe.handle, at, level, DEFECT_DECAY) != 0 ||
            crz_chan_add_asperity(env.afe.handle, at + DEFECT_BITS, -level, DEFECT_DECAY) != 0)
          fail("asperity not accepted by the channel model");
      end

      // Drop whole bits of earlier preamble slides, so that the gate follows the new alignment
      read_offset -= $floor(read_offset + 0.5);
      set_offsets(point_ppm[n], 0.0, read_offset);
      gain_error_db = 0.0;
      gate_hold[0] = (point_lead[n] + SECTOR_BITS + LANES - 1) / LANES + 4;
      info_before = model_info.size();
      read_point(0, name, good, phase, point_lead[n], SYNC_B_OFFSET);
      points++;
      if (jitter_rms > worst) worst = jitter_rms;
      env.status_sink.select(0, statuses);
      result = statuses.size() == 1 ? result_name(int'(statuses[0].status.result)) : "NONE";

      // Take the frame from the model, which the status and data have just matched, and hold it
      // to the gate sample of the first of the last 24 bits of mark B as written. The sample is
      // looked up rather than counted from the lead, because a start near half a bit can lock the
      // loops on the neighbouring bit, and the marks are then read one sample off.
      written_frame = -1;
      foreach (gate_instant[k])
        if (written_frame < 0 && longint'($floor(gate_instant[k])) ==
            track_position[0] + longint'(MARK_B_END - int'(FRAME_LEAD) + 1))
          written_frame = k;
      frame = -1;
      sync_a = -1;
      sync_b = -1;
      if (model_info.size() == info_before + 16) begin
        frame = model_info[info_before+3];
        sync_a = model_info[info_before+4];
        sync_b = model_info[info_before+5];
      end

      // Compare a GOOD sector with the written data here. check_reads looks the written sector up
      // by status sequence, and every read after the first has a sequence past the one sector.
      data_right = 1;
      if (good) begin
        if (env.rd_sink.packets.size() != 1 || env.rd_sink.packets[0].words.size() != SECTOR_WORDS)
          data_right = 0;
        else
          foreach (env.rd_sink.packets[0].words[w])
            if (env.rd_sink.packets[0].words[w] != written[0].words[w]) data_right = 0;
      end
      if (!good) data_note = "not checked";
      else if (data_right) data_note = "as written";
      else data_note = "NOT as written";
      $display("defect frame: %s, %s, frame %0d, written frame %0d, model sync A %0d B %0d, data %s",
               name, result, frame, written_frame, sync_a, sync_b, data_note);

      if (!good || slipped || !(jitter_rms < JITTER_TARGET) || frame != written_frame || !data_right)
        begin
        misses++;
        fail($sformatf("point %s missed: sector %s, jitter %0.2f %% T RMS, drift %0.3f T, frame %0d (written %0d), data %s",
                       name, result, 100.0 * jitter_rms, worst_drift, frame, written_frame,
                       data_note));
      end

      // Give the frequency register that the sector ended with
      env.apb.read(REG_LOOP_FREQ, freq, failed);
      if (failed) fail("LOOP_FREQ read reported PSLVERR");
      $display("defect row | %0d | %s | %0d | %0d | %0.0f | %0.2f | %s | %s | %0.2f | %0.3f | %s | %0d | %s",
               LANES, kinds[point_kind[n]], point_start[n], point_lead[n], point_ppm[n], phase,
               gain_locked ? "yes" : "no", phase_locked ? "yes" : "no", 100.0 * jitter_rms,
               worst_drift, result, $signed(freq[15:0]),
               good ? (slipped ? "good, slipped" : "good") : "failed");

      // Give the first gate clock whose samples take a new gain code
      step_clock = -1;
      foreach (gate_gain[k]) if (step_clock < 0 && gate_gain[k] != gate_gain[0]) step_clock = k;
      $display("defect gain: %s, gain code %0d to %0d on the samples of gate clock %0d",
               name, gate_gain[0], step_clock < 0 ? gate_gain[0] : gate_gain[step_clock],
               step_clock);
    end
    crz_chan_clear_events(env.afe.handle);
    gate_hold.delete();
    check_loop_registers();
    $display("preamble defects: %0d points, %0d missed, worst jitter %0.2f %% T RMS", points,
             misses, 100.0 * worst);
  endtask

  // Frozen-loops retry of a sector after a normal read of it. The retry keeps the gain code and
  // the frequency of the normal read and takes its phase from its preamble, so it must lock like
  // a normal read. Nothing tracks its data field, so the decode is required only when the held
  // frequency is within 3 ppm of the track (0.12 T of drift at the end of the sector).
  task automatic frozen_retry();
    bit good;
    bit failed;
    logic [31:0] freq_before;
    logic [31:0] freq_after;
    real held_ppm;
    int steady;

    set_offsets(0.0, gain_error_db, read_offset);
    write_sectors(1);
    read_point(0, "normal read", good);
    if (!good) fail("normal read before the retry failed");
    check_loop_registers();
    env.apb.read(REG_LOOP_FREQ, freq_before, failed);
    if (failed) fail("LOOP_FREQ read reported PSLVERR");
    held_ppm = -real'($signed(freq_before[15:0])) / (real'(LANES) * 1048576.0) * 1.0e6;

    env.apb.write(REG_RETRY, 32'd3, failed);
    if (failed) fail("RETRY write reported PSLVERR");
    retry_mode = 3;
    read_point(0, "frozen-loops retry", good);
    check_loop_registers();

    // Check what the retry holds
    if (!phase_locked)
      fail($sformatf("frozen-loops retry: phase not locked at the end of the preamble (%0.3f T)",
                     lock_phase_error));
    steady = 1;
    foreach (gate_gain[k]) if (gate_gain[k] != gate_gain[0]) steady = 0;
    if (!steady) fail("frozen-loops retry: the gain code moved during the sector");
    env.apb.read(REG_LOOP_FREQ, freq_after, failed);
    if (failed) fail("LOOP_FREQ read reported PSLVERR");
    if (freq_after != freq_before)
      fail($sformatf("frozen-loops retry: LOOP_FREQ %0d after it, %0d before",
                     $signed(freq_after[15:0]), $signed(freq_before[15:0])));
    $display("frozen-loops retry: held frequency %0.2f ppm against a track at 0 ppm", held_ppm);
    if (held_ppm <= 3.0 && held_ppm >= -3.0) begin
      if (!good) fail("frozen-loops retry failed with the held frequency within 3 ppm");
    end else begin
      $display("frozen-loops retry: decode not required, sector %s", good ? "good" : "failed");
    end

    env.apb.write(REG_RETRY, 32'd0, failed);
    retry_mode = 0;
    read_point(0, "normal read after the retry", good);
    if (!good) fail("normal read after the retry failed");
  endtask

  // Write CONTROL with CHAN_RESET, setup and access phases in the next two clocks, and return
  // the access clock
  task automatic chan_reset(output longint access);
    @(negedge clk);
    chan_reset_access = env.clock() + 2;
    bus.psel = 1;
    bus.penable = 0;
    bus.pwrite = 1;
    bus.paddr = REG_CONTROL;
    bus.pwdata = control_bits | (32'(1) << CONTROL_CHAN_RESET);
    bus.pstrb = 4'hF;
    bus.pprot = '0;
    @(negedge clk);
    bus.penable = 1;
    @(posedge clk);
    access = env.clock();
    if (!bus.pready || bus.pslverr || access != chan_reset_access)
      fail($sformatf("CONTROL write: pready %0d pslverr %0d at clock %0d, access clock %0d expected",
                     bus.pready, bus.pslverr, access, chan_reset_access));
    @(negedge clk);
    env.apb.idle();
  endtask

  // Soft reset with the loops closed and the phase code half a bit from 0. The code walks home by
  // at most 2 x LANES codes a clock and is 0 from reset clock 1 + 64 / (2 x LANES) to the end.
  task automatic soft_reset_phase();
    real offsets[6] = '{0.0, 0.3, 0.6, 0.15, 0.45, 0.75};
    int zero_from = 1 + 64 / PHASE_STEP_MAX;
    int start_code = -1;
    int code;
    longint access;
    int s;

    write_sectors($size(offsets) + 1);

    // Read sectors at other offsets until the code ends between 32 and 96
    for (s = 0; s < $size(offsets); s++) begin
      set_offsets(ppm, gain_error_db, offsets[s]);
      read_offset = offsets[s];
      clear_reads();
      read_sectors(s, 1);
      check_reads(s, 1, 200000);
      code = int'(bus.afe_phase_code);
      $display("soft reset phase: sector %0d read at offset %0.2f T, phase code %0d", s,
               offsets[s], code);
      if (code >= 32 && code <= 96) break;
    end
    if (s == $size(offsets)) begin
      fail("no sector left the phase code between 32 and 96");
      return;
    end

    // Reset and follow the code through the 16 clocks and a few after them
    chan_reset(access);
    for (int n = 1; n <= CHAN_RESET_CLOCKS + 4; n++) begin
      @(posedge clk);
      code = int'(bus.afe_phase_code);
      if (n == 1) start_code = code;
      $display("soft reset phase: reset clock %0d, phase code %0d, gain code %0d", n, code,
               bus.afe_gain_code);
      if (n >= zero_from && code != 0)
        fail($sformatf("reset clock %0d: phase code %0d, 0 expected from reset clock %0d", n,
                       code, zero_from));
      if (n >= 2 && n <= CHAN_RESET_CLOCKS && bus.afe_gain_code != GAIN_CODE_NOMINAL)
        fail($sformatf("reset clock %0d: gain code %0d, expected %0d", n, bus.afe_gain_code,
                       GAIN_CODE_NOMINAL));
    end
    $display("soft reset phase: %0d lanes, code %0d at reset clock 1, %0d step errors so far",
             LANES, start_code, phase_step_errors);
    if (start_code < 32 || start_code > 96)
      fail($sformatf("phase code %0d in reset clock 1, not between 32 and 96", start_code));

    // The next sector on the track, whose gate takes the next sequence number, still reads GOOD
    repeat (200) @(posedge clk);
    clear_reads();
    read_sectors(s + 1, 1);
    check_reads(s + 1, 1, 200000);
  endtask

  // A clean sector read as written and one read with every ADC sample negated
  task automatic polarity();
    crz_tb_status statuses[$];
    real scale[2] = '{ADC_SCALE, -ADC_SCALE};

    write_sectors(2);
    for (int s = 0; s < 2; s++) begin
      env.afe.set("adc_scale", scale[s]);
      read_sectors(s, 1, -1, 0.0, 0.0);
    end
    env.afe.set("adc_scale", ADC_SCALE);
    check_reads(0, 2, 200000);

    env.status_sink.select(0, statuses);
    foreach (statuses[i]) begin
      $display("polarity: sector %0d %s, result %0d, local iterations %0d, corrected bits %0d", i,
               i == 0 ? "as written" : "negated", statuses[i].status.result,
               statuses[i].status.local_iters, statuses[i].status.corrected_bits);
      if (statuses[i].status.result != RESULT_GOOD || statuses[i].status.corrected_bits != 0)
        fail($sformatf("sector %0d: result %0d with %0d corrected bits, GOOD with 0 expected", i,
                       statuses[i].status.result, statuses[i].status.corrected_bits));
    end
  endtask

  // Exact zone, frozen loops and RETRY_FORCE_SYNC, then sectors with both marks missed. The zone
  // holds the [1, 2, 1] target, or the ideal PR4 channel when pr4 is set.
  task automatic forced_setup(int count, bit pr4 = 0);
    int mark_offsets[3] = '{8, 16, 24};
    int mark_b_offsets[3] = '{2, 4, 6};
    int unsigned designed[64];

    // Build the exact zone on the reset values, which hold the defect and sync fields
    crz_model_zone_defaults(zone_words);
    foreach (zone_words[w]) zone_image[0][w] = zone_words[w];
    if (pr4) begin
      // Set the target [3, 0, -3] and one held tap of 256 on t3
      set_field(0, 13, 0, 4, 3);
      set_field(0, 13, 4, 4, 0);
      set_field(0, 13, 8, 4, -3);
      for (int t = 0; t < 10; t++) set_field(0, 2 + t, 0, 10, t == 3 ? 256 : 0);
      set_field(0, 12, 4, 4, 3);

      // Take acq_level and acq_ripple from the zone designed on the PR4 readback
      if (crz_model_design_zone_pr4(PR4_ADC_SCALE, seed, designed) < 0)
        fail("PR4 zone design failed");
      set_field(0, 14, 0, 8, 128);
      set_field(0, 14, 16, 13, int'(designed[14][28:16]));
      set_field(0, 14, 29, 3, int'(designed[14][31:29]));
      $display("PR4 zone: gain_default %0d, acq_level %0d, acq_ripple %0d",
               zone_image[0][14][7:0], zone_image[0][14][28:16], zone_image[0][14][31:29]);
    end else begin
      set_field(0, 13, 0, 4, 1);
      set_field(0, 13, 4, 4, 2);
      set_field(0, 13, 8, 4, 1);
      for (int t = 0; t < 10; t++) set_field(0, 2 + t, 0, 10, t == 3 ? 128 : 0);
    end
    set_field(0, 25, 0, 4, 0);
    reload_zone();
    gain_default = int'(zone_image[0][14][7:0]);

    // Freeze both loops and force the frame
    control_bits |= CONTROL_HOLD_LOOPS;
    reg_write(REG_CONTROL, control_bits);
    crz_read_hold(model, 1, 1);
    set_retry(RETRY_FORCE_SYNC);

    // Flip three code bits inside each mark, two transition bits each, so neither mark matches
    foreach (mark_offsets[i]) flip_code_bits.push_back(SYNC_A_OFFSET + mark_offsets[i]);
    foreach (mark_b_offsets[i]) flip_code_bits.push_back(SYNC_B_OFFSET + mark_b_offsets[i]);
    write_sectors(count);
    flip_code_bits.delete();
  endtask

  // Forced frames with both marks missed, read with the gate on the first preamble bit and one bit
  // before it, each as written and with every ADC sample negated. The samples are the exact
  // [1, 2, 1] response at 4 codes per unit and the loops are frozen, so every decision is right
  // and a sector decodes only when its frame lies on the last 24 bits of mark B as written.
  task automatic forced_frame();
    int leads[4] = '{0, 0, 1, 1};
    int signs[4] = '{1, -1, 1, -1};
    crz_tb_status statuses[$];
    int missed = 0;

    if (!model_write) begin
      fail("forced_frame writes its marks from the write model and needs +model_write");
      return;
    end
    forced_setup($size(leads));

    // Read each sector once, in order, so that its status sequence names it
    foreach (leads[s]) begin
      string name = $sformatf("%s, gate %0d bits before the preamble",
                              signs[s] > 0 ? "as written" : "negated", leads[s]);

      read_offset -= $floor(read_offset + 0.5);
      set_offsets(0.0, 0.0, read_offset);
      env.afe.exact_scale = 4 * signs[s];
      clear_reads();
      read_sectors(s, 1, -1, 0.0, 0.0, leads[s]);
      check_reads(s, 1, 400000);
      env.status_sink.select(0, statuses);
      if (statuses.size() != 1) continue;
      $display("forced frame row | %0d | %s | %0d | %s | %0d | %0d | %0d", LANES,
               signs[s] > 0 ? "written" : "negated", leads[s],
               result_name(int'(statuses[0].status.result)), statuses[0].status.global_iters,
               statuses[0].status.local_iters, statuses[0].status.corrected_bits);
      if (statuses[0].status.result != RESULT_GOOD) begin
        missed++;
        fail($sformatf("forced frame %s: %s, GOOD expected", name,
                       result_name(int'(statuses[0].status.result))));
      end
    end
    env.afe.exact_scale = 0;
    set_retry(RETRY_NORMAL);
    $display("forced frame: %0d lanes, %0d reads, %0d not GOOD", LANES, $size(leads), missed);
  endtask

  // Forced frames after a track held at NRZ 0 or 1 up to the sector, with the sector's NRZ as
  // written or inverted, and the gate on the first preamble bit and one bit before it. With every
  // decision right, a sector decodes to its written data with no corrected bit only when its frame
  // starts on the first of the last 24 bits of mark B, because a frame one bit off carries about
  // half of its codeword bits wrong.
  task automatic forced_level();
    int leads[$] = '{0, 1};
    forced_reads("forced level", leads, 0);
  endtask

  // The same reads on the ideal PR4 channel, with the gate up to 32 bits ahead of the preamble.
  // The target is DC-free, so the held track reads zero at either level and the samples ahead of
  // the first preamble transition do not tell the level.
  task automatic early_gate_forced();
    int leads[$] = '{0, 1, 2, 3, 7, 10, 15, 18, 20, 21, 22, 28, 32};
    text_list_t items;
    string text;

    if ($value$plusargs("gate_leads=%s", text)) begin
      leads.delete();
      items = split_list(text);
      foreach (items[n]) begin
        int lead;
        if ($sscanf(items[n], "%d", lead) != 1 || lead < 0 || lead > 32)
          fail($sformatf("+gate_leads: %s is not a lead of 0 to 32 bits", items[n]));
        else leads.push_back(lead);
      end
    end
    forced_reads("early gate forced", leads, 1);
  endtask

  // Read one sector per gate lead, NRZ and track level, in order, so that its status sequence
  // names it
  task automatic forced_reads(string label, int leads[$], bit pr4);
    bit inverts[4] = '{0, 1, 1, 0};
    bit levels[4] = '{0, 1, 0, 1};
    int reads = leads.size() * $size(levels);
    crz_tb_status statuses[$];
    int missed = 0;

    if (!model_write) begin
      fail($sformatf("%s writes its marks from the write model and needs +model_write", label));
      return;
    end
    if (reads == 0) begin
      fail($sformatf("%s: no gate lead to read", label));
      return;
    end
    forced_setup(reads, pr4);
    if (pr4) begin
      env.afe.exact_scale = 2;
      env.afe.exact_target = '{3, 0, -3};
    end else begin
      env.afe.exact_scale = 4;
      env.afe.exact_target = '{1, 2, 1};
    end
    $display({label, " row | lanes | NRZ | track level | gate lead | result | iterations ",
              "| corrected bits | model frame | expected frame"});

    for (int s = 0; s < reads; s++) begin
      int lead = leads[s / $size(levels)];
      bit invert = inverts[s % $size(levels)];
      bit level = levels[s % $size(levels)];
      int frame = int'(MARK_B_END) - int'(FRAME_LEAD) + 1 + lead;
      int model_frame;
      int info_before;
      bit off;
      string nrz_name = "written";
      string name;

      if (invert) nrz_name = "inverted";
      name = $sformatf("%s NRZ after NRZ %0d, gate %0d bits before the preamble", nrz_name, level,
                       lead);

      // Hold the track at the level up to the sector
      read_offset -= $floor(read_offset + 0.5);
      set_offsets(0.0, 0.0, read_offset);
      env.afe.exact_first = track_position[s];
      env.afe.exact_level = level;
      env.afe.exact_invert = invert;
      clear_reads();
      read_sectors(s, 1, -1, 0.0, 0.0, lead);

      // Check the held level and the first preamble samples (NRZ 0, 1, 1, 0 from the first bit)
      if (gate_instant.size() < lead + 4 ||
          longint'($floor(gate_instant[0])) != track_position[s] - longint'(lead)) begin
        fail($sformatf("%s %s: first gate sample not on bit %0d of the track", label, name,
                       track_position[s] - longint'(lead)));
      end else begin
        for (int i = 0; i < lead + 4; i++) begin
          int want = 0;
          for (int j = 0; j < 3; j++) begin
            int bit_index = i - lead - j;
            int nrz = bit_index < 0 ? int'(level) : ((bit_index + 1) / 2 % 2) ^ int'(invert);
            want += env.afe.exact_target[j] * (2 * nrz - 1);
          end
          want *= env.afe.exact_scale;
          if (gate_samples[i] != want)
            fail($sformatf("%s %s: gate sample %0d is %0d, expected %0d", label, name, i,
                           gate_samples[i], want));
        end
      end
      info_before = model_info.size();
      check_reads(s, 1, 400000);

      // Require GOOD with every channel decision right, and the model framed as written
      env.status_sink.select(0, statuses);
      if (statuses.size() != 1 || model_info.size() != info_before + 16) begin
        missed++;
        continue;
      end
      model_frame = model_info[info_before+3];
      $display("%s row | %0d | %s | %0d | %0d | %s | %0d/%0d | %0d | %0d | %0d", label, LANES,
               nrz_name, level, lead, result_name(int'(statuses[0].status.result)),
               statuses[0].status.global_iters, statuses[0].status.local_iters,
               statuses[0].status.corrected_bits, model_frame, frame);
      off = 1;
      if (statuses[0].status.result != RESULT_GOOD)
        fail($sformatf("%s %s: %s, GOOD expected", label, name,
                       result_name(int'(statuses[0].status.result))));
      else if (statuses[0].status.corrected_bits != 0)
        fail($sformatf("%s %s: GOOD with %0d corrected bits, frame or decisions off", label,
                       name, statuses[0].status.corrected_bits));
      else if (model_frame != frame)
        fail($sformatf("%s %s: model frames at sector bit %0d, expected %0d", label, name,
                       model_frame, frame));
      else off = 0;
      missed += off;
    end
    env.afe.exact_scale = 0;
    env.afe.exact_first = -1;
    env.afe.exact_target = '{1, 2, 1};
    set_retry(RETRY_NORMAL);
    $display("%s: %0d lanes, %0d reads, %0d not GOOD or off the frame", label, LANES, reads,
             missed);
  endtask

  initial begin
    string text;
    text_list_t items;

    model = -1;

    // Leave the ports to the bench that +bench names
    if ($test$plusargs("bench=")) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "back_to_back";
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 4;
    if (!$value$plusargs("snr=%f", read_snr)) read_snr = SNR_REF;
    model = crz_read_open(LANES);
    $display("%s, %0d lanes, seed %0d, user density %0.2f, SNR %0.1f dB", scenario, LANES, seed,
             USER_DENSITY, read_snr);

    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("gain_error_db=%f", gain_error_db));
    void'($value$plusargs("read_offset=%f", read_offset));
    $display("channel: %0.0f ppm, gain error %0.1f dB, read offset %0.2f T", ppm, gain_error_db,
             read_offset);

    check_each_gate = $test$plusargs("check_timing");
    model_write = $test$plusargs("model_write");

    // Take the code words to write over the sectors, as end bit and hex word, bit 31 first
    if ($value$plusargs("write_over=%s", text)) begin
      items = split_list(text);
      foreach (items[n]) begin
        int last;
        logic [31:0] word;

        if ($sscanf(items[n], "%d:%h", last, word) != 2 || last < 32 || last >= SECTOR_BITS)
          fail($sformatf("+write_over: %s is not end:word with the end 32 to %0d", items[n],
                         SECTOR_BITS - 1));
        else begin
          over_end.push_back(last);
          over_word.push_back(word);
          $display("write over: code word %08h ending on sector bit %0d", word, last);
        end
      end
      if (over_end.size() == 0) fail("+write_over gives no word");
      if (!model_write) fail("+write_over needs +model_write");
    end
    setup(scenario == "zone_switch" || scenario == "zone_switch_replay" ? 2 : 1);
    set_offsets(ppm, gain_error_db, read_offset);

    // Hold the gain and timing loops at their reset codes when the test checks decoding alone
    if ($test$plusargs("hold_loops")) begin
      control_bits = CONTROL_HOLD_LOOPS;
      reg_write(REG_CONTROL, control_bits);
      crz_read_hold(model, 1, 1);
      $display("gain and timing loops held");
    end

    case (scenario)
      "back_to_back": back_to_back();
      "uncorrectable": uncorrectable();
      "throughput": throughput();
      "erasure_burst": erasure_burst();
      "asperity_sync_a": asperity_sync_a();
      "sync_late": sync_late();
      "sync_late_edge": sync_late_edge();
      "overrun": overrun();
      "status_lost": status_lost();
      "replay": replay();
      "extended_caps": extended_caps();
      "retry_modes": retry_modes();
      "redecode": redecode();
      "postamble_fall": postamble_fall();
      "uncorrectable_pair": uncorrectable_pair();
      "erasure_spread": erasure_spread();
      "deadline": deadline();
      "zone_switch": zone_switch();
      "zone_switch_replay": zone_switch_replay();
      "hard_reset": hard_reset();
      "reset_first_gate": reset_first_gate();
      "acquisition": acquisition();
      "k_run": k_run();
      "slips": slips();
      "defect_timing": defect_timing();
      "asperity_preamble": asperity_preamble();
      "preamble_defect": preamble_defect();
      "frozen_retry": frozen_retry();
      "soft_reset_phase": soft_reset_phase();
      "polarity": polarity();
      "forced_frame": forced_frame();
      "forced_level": forced_level();
      "early_gate_forced": early_gate_forced();
      "gain_swing": gain_swing(0);
      "gain_phase": gain_phase();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    $display("loop codes: %0d clocks compared with the model, %0d differ", loop_clocks,
             loop_errors);
    if (loop_clocks == 0) fail("no clock of loop codes compared");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Give up on a hang
  initial begin
    int limit;
    if (!$value$plusargs("max_clocks=%d", limit)) limit = 2000000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: clock limit of %0d reached", limit);
    $finish;
  end
endmodule
