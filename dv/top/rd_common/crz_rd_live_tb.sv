// Live read path against the clock-by-clock model

module crz_rd_live_tb;
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;
  import crz_rd_dpi_pkg::*;
  import crz_acc_dpi_pkg::*;

  parameter int unsigned LANES = 8;

  localparam int SECTOR_CLOCKS = (SECTOR_BITS + LANES - 1) / LANES;
  localparam real USER_DENSITY = 2.0;
  localparam real SNR_REF = 23.0;
  localparam int ACCURACY_TRAIN = 2;

  logic clk = 0;
  logic rst_n;
  always #1 clk = ~clk;

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(ADC_W)
  ) adc (
      .clk(clk)
  );
  crz_sample_if #(
      .LANES(LANES),
      .W(FE_W)
  ) fe (
      .clk(clk)
  );
  crz_sample_if #(
      .LANES(LANES),
      .W(EQ_W)
  ) eq (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));

  logic ta_flag;
  crz_event_t events;
  logic signed [7:0] dc_offset;
  logic [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps;

  crz_frontend #(
      .LANES(LANES)
  ) frontend (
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

  crz_equalizer #(
      .LANES(LANES)
  ) equalizer (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .fe   (fe),
      .dec  (dec),
      .eq   (eq),
      .taps (taps)
  );

  crz_fdts #(
      .LANES(LANES)
  ) fdts (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .eq   (eq),
      .dec  (dec)
  );

  int seed;
  int chan;
  int model;
  int errors = 0;
  int compared = 0;
  longint clock = 0;
  int unsigned zone_words[2][64];
  string scenario;
  int lms_shift;
  int adapt;
  int accuracy_sectors;

  // Tap rule checks on the design's own outputs
  logic [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps_before;
  logic [9:0] zero_step;
  logic [9:0] all_erased;
  logic [9:0] load_clock;
  logic [9:0] quiet;
  logic [9:0] step_bank;
  bit adapt_before = 0;
  int freeze_checked = 0;
  int defect_checked = 0;
  int tap_changes = 0;
  bit collect = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 200) $display("TEST FAILED: [%0d] %s", clock, message);
  endfunction

  function automatic int field(int unsigned word, int low, int width);
    return int'((word >> low) & ((32'd1 << width) - 1));
  endfunction

  function automatic int signed_field(int unsigned word, int low, int width);
    int value = field(word, low, width);
    return value >= (1 << (width - 1)) ? value - (1 << width) : value;
  endfunction

  // Zone words into the bank and into the model
  task automatic set_bank(int bank, int zone);
    int image[33];
    crz_zone_t value;
    int unsigned w[64];

    w = zone_words[zone];
    value = '0;
    value.fe.dc_shift = 4'(field(w[0], 0, 4));
    value.fe.asym_coef = 8'(field(w[0], 8, 8));
    value.fe.ta_threshold = 8'(field(w[0], 16, 8));
    value.fe.dropout_threshold = 8'(field(w[0], 24, 8));
    value.fe.dropout_length = 5'(field(w[1], 0, 5));
    value.fe.guard_bits = 5'(field(w[1], 8, 5));
    for (int j = 0; j < EQ_TAPS; j++) begin
      value.eq.taps[j] = EQ_TAP_W'(field(w[2+j], 0, 10));
      value.eq.amp[j]  = EQ_AMP_W'(field(w[2+j], 16, 8));
    end
    value.eq.lms_shift = 4'(field(w[12], 0, 4));
    value.eq.held_tap = EQ_HELD_W'(field(w[12], 4, 4));
    for (int j = 0; j < TARGET_TAPS; j++) value.target.g[j] = TARGET_W'(field(w[13], 4 * j, 4));
    value.gain.gain_default = 8'(field(w[14], 0, 8));
    value.timing.freq_default = FREQ_W'(field(w[15], 0, 20));
    cfg.bank[bank] = value;

    image[0] = field(w[0], 0, 4);
    image[1] = signed_field(w[0], 8, 8);
    image[2] = field(w[0], 16, 8);
    image[3] = field(w[0], 24, 8);
    image[4] = field(w[1], 0, 5);
    image[5] = field(w[1], 8, 5);
    for (int j = 0; j < EQ_TAPS; j++) image[6+j] = signed_field(w[2+j], 0, 10);
    for (int j = 0; j < TARGET_TAPS; j++) image[16+j] = signed_field(w[13], 4 * j, 4);
    image[19] = field(w[14], 0, 8);
    image[20] = signed_field(w[15], 0, 20);
    image[21] = field(w[12], 0, 4);
    image[22] = field(w[12], 4, 4);
    for (int j = 0; j < EQ_TAPS; j++) image[23+j] = signed_field(w[2+j], 16, 8);
    void'(crz_live_set_bank(model, bank, image));
  endtask

  // Compare one stream clock
  function automatic void compare_stream(string name, int result[104], int base, logic valid,
                                         logic [LANES-1:0][7:0] data, logic [LANES-1:0] erase,
                                         logic [LANES-1:0] x, crz_tag_t tag, bit with_x);
    if (int'(valid) != result[base]) begin
      fail($sformatf("%s valid %0d, model %0d", name, valid, result[base]));
      return;
    end
    if (!valid) return;
    for (int i = 0; i < LANES; i++) begin
      if (int'($signed(data[i])) != result[base+1+i])
        fail($sformatf(
             "%s lane %0d sample %0d, model %0d", name, i, $signed(data[i]), result[base+1+i]));
      if (int'(erase[i]) != result[base+9+i])
        fail($sformatf("%s lane %0d erase %0d, model %0d", name, i, erase[i], result[base+9+i]));
      if (with_x && int'(x[i]) != result[base+17+i])
        fail($sformatf("%s lane %0d decision %0d, model %0d", name, i, x[i], result[base+17+i]));
    end
    if (int'(tag.start) != result[base+25] || int'(tag.bank) != result[base+26] ||
        int'(tag.zone) != result[base+27] || int'(tag.retry) != result[base+28])
      fail($sformatf("%s tag differs from the model", name));
  endfunction

  // Step the model with what the units sample and compare what they drive
  always @(posedge clk) begin
    int result[104];
    int tag[4];
    byte lanes[8];
    byte unsigned erase[8];
    logic [LANES-1:0][7:0] fe_data;
    logic [LANES-1:0][7:0] eq_data;
    logic [LANES-1:0][7:0] dec_data;

    clock++;
    if (model >= 0) begin
      tag[0] = int'(adc.tag.start);
      tag[1] = int'(adc.tag.bank);
      tag[2] = int'(adc.tag.zone);
      tag[3] = int'(adc.tag.retry);
      for (int i = 0; i < 8; i++) begin
        lanes[i] = i < LANES ? byte'($signed(adc.data[i])) : 8'sd0;
        erase[i] = i < LANES ? 8'(adc.erase[i]) : 8'd0;
      end
      void'(crz_live_set_adapt(model, int'(cfg.glb.eq_adapt)));
      void'(crz_live_clock(
          model,
          int'(rst_n),
          int'(cfg.chan_rst),
          int'(cfg.glb.dc_freeze),
          int'(adc.valid),
          tag,
          lanes,
          erase,
          result
      ));
      if (rst_n && !cfg.chan_rst) begin
        for (int i = 0; i < LANES; i++) begin
          fe_data[i]  = fe.data[i];
          eq_data[i]  = eq.data[i];
          dec_data[i] = dec.y[i];
        end
        compare_stream("fe", result, 0, fe.valid, fe_data, fe.erase, '0, fe.tag, 0);
        compare_stream("eq", result, 29, eq.valid, eq_data, eq.erase, '0, eq.tag, 0);
        compare_stream("dec", result, 58, dec.valid, dec_data, dec.erase, dec.x, dec.tag, 1);
        if (int'(ta_flag) != result[87])
          fail($sformatf("ta_flag %0d, model %0d", ta_flag, result[87]));
        if (int'(events.ta_event) != result[88] || int'(events.dropout_event) != result[89])
          fail($sformatf(
               "events ta %0d dropout %0d, model %0d %0d (ta_flag %0d, fe.valid %0d)",
               events.ta_event,
               events.dropout_event,
               result[88],
               result[89],
               ta_flag,
               fe.valid
               ));
        if (int'(dc_offset) != result[90])
          fail($sformatf("dc_offset %0d, model %0d", dc_offset, result[90]));
        for (int j = 0; j < EQ_TAPS; j++) begin
          int tap;
          tap = signed_field(32'(taps[j]), 0, EQ_TAP_W);
          if (tap != result[94+j]) fail($sformatf("tap %0d is %0d, model %0d", j, tap, result[94+j]));
        end
        if (fe.valid || eq.valid || dec.valid) compared++;
      end
    end
  end

  // Freeze, zero-step and constraint rules, from the taps port alone
  always @(posedge clk) begin
    logic erased;
    logic held;
    int held_field;
    int cursor;

    // held tap of the decision clock whose step lands now
    held_field = int'(cfg.bank[step_bank[8]].eq.held_tap);
    cursor = held_field < 1 ? 1 : held_field > EQ_TAPS - 2 ? EQ_TAPS - 2 : held_field;

    erased = dec.valid;
    for (int i = 0; i < LANES; i++) if (!dec.erase[i]) erased = 0;
    if (!rst_n || cfg.chan_rst) begin
      quiet <= '0;
      adapt_before <= 0;
    end else begin
      quiet <= {quiet[8:0], 1'b1};
      zero_step <= {zero_step[8:0], !dec.valid || dec.tag.retry == RETRY_FROZEN || erased};
      all_erased <= {all_erased[8:0], erased};
      load_clock <= {load_clock[8:0], fe.valid && fe.tag.start && fe.tag.retry != RETRY_FROZEN};
      step_bank <= {step_bank[8:0], dec.tag.bank};
      adapt_before <= cfg.glb.eq_adapt;

      if (quiet[0]) begin
        held = taps == taps_before;
        if (!held) tap_changes++;

        // eq_adapt low in the clock before, and no load, holds every tap
        if (!adapt_before && !load_clock[0]) begin
          freeze_checked++;
          if (!held) fail("taps moved while eq_adapt was low");
        end

        // a decision clock without a usable lane gives a step of 0 nine clocks later
        if (&quiet[9:0] && zero_step[8] && !load_clock[0]) begin
          if (all_erased[8]) defect_checked++;
          if (!held) fail("taps moved on the step of a decision clock with no usable lane");
        end

        // the held tap only loads, and the difference of its neighbours only loads or saturates
        if (!load_clock[0] && taps[cursor] != taps_before[cursor])
          fail("held tap changed outside a load");
        if (!load_clock[0] && $signed(taps[cursor+1]) - $signed(taps[cursor-1]) !=
            $signed(taps_before[cursor+1]) - $signed(taps_before[cursor-1]) &&
            !(taps[cursor-1] inside {10'h200, 10'h1FF} || taps[cursor+1] inside {10'h200, 10'h1FF}))
          fail("difference of the held tap's neighbours changed outside a load");
      end
      taps_before <= taps;
    end
  end

  // Keep the design's decision stream of a read for the measurements
  always @(posedge clk) begin
    byte y[8];
    byte unsigned x[8];
    byte unsigned erase[8];

    if (collect && rst_n && dec.valid) begin
      for (int i = 0; i < 8; i++) begin
        y[i] = i < LANES ? byte'($signed(dec.y[i])) : 8'sd0;
        x[i] = i < LANES ? 8'(dec.x[i]) : 8'd0;
        erase[i] = i < LANES ? 8'(dec.erase[i]) : 8'd0;
      end
      crz_acc_stream_push(LANES, y, x, erase);
    end
  end

  // ADC samples of one read, kept so that later reads see exactly the same samples
  byte kept_samples[$];
  bit keep_samples = 0;
  bit replay_samples = 0;

  // Write one sector of random words onto the track
  task automatic write_track(int position);
    int unsigned words[1024];
    byte unsigned nrz[SECTOR_BITS];
    byte unsigned precomp[SECTOR_BITS];
    byte unsigned chunk_nrz[8];
    byte unsigned chunk_precomp[8];
    byte unsigned precomp_table[8];

    foreach (words[w]) words[w] = $urandom();
    foreach (precomp_table[i]) precomp_table[i] = 0;
    crz_model_write_sector(words, precomp_table, 0, nrz, precomp);
    for (int k = 0; k < SECTOR_BITS; k += 8) begin
      for (int i = 0; i < 8; i++) begin
        chunk_nrz[i] = k + i < SECTOR_BITS ? nrz[k+i] : 8'd0;
        chunk_precomp[i] = 0;
      end
      void'(crz_chan_write(
          chan, position + k, SECTOR_BITS - k < 8 ? SECTOR_BITS - k : 8, chunk_nrz, chunk_precomp
      ));
    end
  endtask

  // Read a span of the track through the AFE model, with the gate high for one sector
  task automatic read_sector(int position, int bank, int zone, int gap,
                             crz_retry_e retry = RETRY_NORMAL);
    byte samples[8];
    int replayed = 0;

    @(negedge clk);
    crz_chan_read_begin(chan, real'(position - 4 * LANES));
    for (int n = 0; n < SECTOR_CLOCKS + 4 + gap; n++) begin
      if (replay_samples) foreach (samples[i]) samples[i] = kept_samples[replayed++];
      else crz_chan_clock(chan, int'(cfg.bank[bank[0]].gain.gain_default), 0, samples);
      if (keep_samples) foreach (samples[i]) kept_samples.push_back(samples[i]);
      for (int i = 0; i < LANES; i++) adc.data[i] = samples[i][ADC_W-1:0];
      adc.valid = n < SECTOR_CLOCKS + 4;
      adc.erase = '0;
      adc.tag.start = n == 0;
      adc.tag.bank = bank[0];
      adc.tag.zone = ZONE_W'(zone);
      adc.tag.retry = retry;
      @(negedge clk);
    end
  endtask

  // Three sectors (clean, with a defect, with an asperity across mark A), a soft reset in the
  // middle of a fourth and one more
  task automatic live_sectors();
    write_track(10000);
    write_track(60000);
    write_track(110000);
    void'(crz_chan_add_defect(chan, 60000 + DATA_OFFSET + 9000, 128, 1.0));
    void'(crz_chan_add_asperity(chan, 110000 + SYNC_A_OFFSET - 16, 3.0, 40));
    read_sector(10000, 0, 0, 20);
    $display("sector 0 read, %0d errors so far", errors);
    read_sector(60000, 1, 1, 8);
    $display("sector 1 read with a 128-bit defect, %0d errors so far", errors);
    read_sector(110000, 0, 0, 40);
    $display("sector 2 read with an asperity, %0d errors so far", errors);

    // Soft reset in the middle of a sector, then a clean sector
    fork
      read_sector(10000, 1, 1, 20);
      begin
        repeat (SECTOR_CLOCKS / 2) @(negedge clk);
        cfg.chan_rst = 1;
        repeat (CHAN_RESET_CLOCKS) @(negedge clk);
        cfg.chan_rst = 0;
      end
    join
    read_sector(60000, 0, 0, 40);
    $display("soft reset and one more sector, %0d errors, %0d clocks compared", errors, compared);

  endtask

  // Move every tap but the held one by a random amount in -range..range, its neighbours by the
  // same one, and take out the part of the moves that would change the main-sample amplitude
  function automatic void detune(int zone, int range);
    int pair = $urandom_range(2 * range) - range;
    int held_field = field(zone_words[zone][12], 4, 4);
    int cursor = held_field < 1 ? 1 : held_field > EQ_TAPS - 2 ? EQ_TAPS - 2 : held_field;
    int move[EQ_TAPS];
    int amp[EQ_TAPS];
    int pair_amp;
    real dot = 0.0;
    real norm = 0.0;
    real k;

    for (int j = 0; j < EQ_TAPS; j++) begin
      int own = $urandom_range(2 * range) - range;
      amp[j]  = signed_field(zone_words[zone][2+j], 16, 8);
      move[j] = (j == cursor) ? 0 : (j == cursor - 1 || j == cursor + 1) ? pair : own;
    end

    // Remove the component along the amplitude vector
    pair_amp = amp[cursor-1] + amp[cursor+1];
    for (int j = 0; j < EQ_TAPS; j++) begin
      if (j >= cursor - 1 && j <= cursor + 1) continue;
      dot += real'(amp[j] * move[j]);
      norm += real'(amp[j] * amp[j]);
    end
    dot += real'(pair_amp * pair);
    norm += real'(pair_amp * pair_amp) / 2.0;
    k = (norm > 0.0) ? dot / norm : 0.0;
    for (int j = 0; j < EQ_TAPS; j++) begin
      if (j >= cursor - 1 && j <= cursor + 1) continue;
      move[j] = int'(real'(move[j]) - real'(amp[j]) * k);
    end
    move[cursor-1] = int'(real'(pair) - real'(pair_amp) * k / 2.0);
    move[cursor+1] = move[cursor-1];

    for (int j = 0; j < EQ_TAPS; j++) begin
      int tap = signed_field(zone_words[zone][2+j], 0, 10) + move[j];
      if (tap > 511) tap = 511;
      if (tap < -512) tap = -512;
      zone_words[zone][2+j][9:0] = 10'(tap);
    end
  endfunction

  // Read the sector at position once with the zone image given, keeping the decision stream
  task automatic measured_read(int position, int unsigned words[64], bit enable, int shift,
                               output real mse, output int bit_errors);
    int target[3];

    zone_words[0] = words;
    zone_words[0][12][3:0] = 4'(shift);
    set_bank(0, 0);
    cfg.glb.eq_adapt = enable;
    crz_acc_stream_clear();
    collect = 1;
    read_sector(position, 0, 0, 40);
    collect = 0;
    for (int j = 0; j < 3; j++) target[j] = signed_field(words[13], 4 * j, 4);
    mse = crz_acc_stream_mse(target, 4 * LANES + 20480, 4 * LANES + 24575);
    bit_errors = crz_acc_stream_errors(chan, position - 4 * LANES, position, 20480, zone_words[0]);
    if (mse < 0.0 || bit_errors < 0) fail("decision stream too short to measure");
  endtask

  // Detuned factory taps converge with lms_shift 1 on exactly the samples of the factory read
  task automatic converge();
    int unsigned factory[64];
    int unsigned detuned[64];
    real mse[3];
    int bit_errors[3];
    string name[3] = '{"factory taps, adaptation off", "detuned taps, adaptation off",
                       "detuned taps, adaptation on"};
    real detuning;
    real excess;
    int draws = 0;
    int target[3];

    target = '{3, 0, -3};
    if (crz_model_design_zone_loaded(USER_DENSITY, SNR_REF, target, seed, zone_words[0]) < 0)
      fail("convergence zone design");
    factory = zone_words[0];
    write_track(10000);

    // Keep the samples of the factory read and replay them for the other two
    kept_samples.delete();
    keep_samples = 1;
    measured_read(10000, factory, 0, 1, mse[0], bit_errors[0]);
    keep_samples = 0;
    replay_samples = 1;

    // Redraw the detuning until it costs at least 1 dB of MSE
    do begin
      zone_words[0] = factory;
      detune(0, 24);
      detuned = zone_words[0];
      measured_read(10000, detuned, 0, 1, mse[1], bit_errors[1]);
      detuning = 10.0 * $log10(mse[1] / mse[0]);
      draws++;
      $display("converge: detuning %0d raises the MSE by %0.2f dB", draws, detuning);
    end while (detuning < 1.0 && draws < 50);
    if (detuning < 1.0) fail("no detuning in 50 draws raised the MSE by 1 dB");
    measured_read(10000, detuned, 1, 1, mse[2], bit_errors[2]);
    replay_samples = 0;

    for (int r = 0; r < 3; r++)
      $display("converge: %s: MSE %0.2f over bits 20480..24575, %0d detector errors from bit 20480",
               name[r], mse[r], bit_errors[r]);
    excess = 10.0 * $log10(mse[2] / mse[0]);
    $display("converge: adapted MSE %0.2f dB above the factory taps (limit 0.5 dB)", excess);
    if (excess > 0.5) fail($sformatf("adapted MSE %0.2f dB above the factory taps", excess));
    if (!(bit_errors[2] < bit_errors[1]))
      fail($sformatf("detector errors %0d with adaptation, %0d without", bit_errors[2],
                     bit_errors[1]));
  endtask

  // eq_adapt low in mid-sector and a frozen retry both hold the taps bit for bit
  task automatic freeze();
    logic [EQ_TAPS-1:0][EQ_TAP_W-1:0] held;
    int checked;
    int changes;

    detune(0, 12);
    zone_words[0][12][3:0] = 4'd3;
    set_bank(0, 0);
    cfg.glb.eq_adapt = 1;
    write_track(10000);
    changes = tap_changes;
    fork
      read_sector(10000, 0, 0, 40);
      begin
        repeat (SECTOR_CLOCKS / 3) @(negedge clk);
        checked = freeze_checked;
        cfg.glb.eq_adapt = 0;
        repeat (1500) @(negedge clk);
        cfg.glb.eq_adapt = 1;
        checked = freeze_checked - checked;
      end
    join
    $display("freeze: %0d clocks checked with eq_adapt low, %0d tap changes in the sector",
             checked, tap_changes - changes);
    if (checked < 1400) fail($sformatf("only %0d frozen clocks checked", checked));
    if (tap_changes - changes < 10) fail("the taps hardly moved while adapting");

    // Frozen retry: no load and no step for the whole sector
    @(negedge clk);
    held = taps;
    changes = tap_changes;
    read_sector(10000, 0, 0, 40, RETRY_FROZEN);
    $display("freeze: frozen retry sector, %0d tap changes", tap_changes - changes);
    if (taps != held || tap_changes != changes) fail("taps moved in a frozen retry sector");
    read_sector(10000, 0, 0, 40);
  endtask

  // A 128-bit dropout in mid-sector leaves the taps alone through its flagged span
  task automatic defect();
    detune(0, 12);
    zone_words[0][0] = 32'h0338_F806;
    zone_words[0][1] = 32'h0000_1014;
    zone_words[0][12][3:0] = 4'd3;
    set_bank(0, 0);
    cfg.glb.eq_adapt = 1;
    write_track(60000);
    void'(crz_chan_add_defect(chan, 60000 + DATA_OFFSET + 9000, 128, 1.0));
    read_sector(60000, 0, 0, 40);
    $display("defect: %0d fully flagged decision clocks checked, %0d tap changes", defect_checked,
             tap_changes);
    if (defect_checked < 128 / LANES - 4)
      fail($sformatf("only %0d flagged decision clocks seen", defect_checked));
  endtask

  // Sectors of the accuracy set-up at the reference SNR, with the predictors trained on the
  // design's own decision stream
  task automatic accuracy_point();
    int target[3] = '{3, 0, -3};
    int position;
    int bit_errors;
    int counted_errors = 0;
    int counted_bits = 0;

    if (crz_model_design_zone_loaded(USER_DENSITY, SNR_REF, target, seed, zone_words[0]) < 0)
      fail("accuracy zone design");
    zone_words[0][12][3:0] = 4'd8;
    set_bank(0, 0);
    cfg.glb.eq_adapt = 1;
    void'(crz_chan_set(chan, "mr_asymmetry", 0.0));
    for (int s = 0; s < accuracy_sectors; s++) begin
      position = 10000 + s % 24 * 42000;
      write_track(position);
      crz_acc_stream_clear();
      collect = 1;
      read_sector(position, 0, 0, 40);
      collect = 0;

      // Train on the first sectors, then count detector errors
      if (s < ACCURACY_TRAIN) begin
        if (crz_acc_stream_train(chan, position - 4 * LANES, position, zone_words[0]) < 0)
          fail("decision stream too short to train on");
        if (s == ACCURACY_TRAIN - 1) crz_acc_stream_predictors(zone_words[0]);
        $display("accuracy: sector %0d read for training, %0d mismatches so far", s, errors);
      end else begin
        bit_errors = crz_acc_stream_errors(chan, position - 4 * LANES, position, 0, zone_words[0]);
        if (bit_errors < 0) fail("decision stream too short to measure");
        counted_errors += bit_errors;
        counted_bits += DATA_BITS;
        $display("accuracy: sector %0d read, %0d detector errors, %0d mismatches so far", s,
                 bit_errors, errors);
      end
    end
    $display("accuracy: detector BER %0.2e (%0d errors in %0d bits) at %0.1f dB",
             real'(counted_errors) / real'(counted_bits), counted_errors, counted_bits, SNR_REF);
  endtask

  initial begin
    int target[3];
    model = -1;
    rst_n = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "live";
    if (!$value$plusargs("lms_shift=%d", lms_shift)) lms_shift = 8;
    if (!$value$plusargs("adapt=%d", adapt)) adapt = 0;
    if (!$value$plusargs("sectors=%d", accuracy_sectors)) accuracy_sectors = 6;
    $display("live path lockstep, %0d lanes, seed %0d, scenario %s", LANES, seed, scenario);

    // Two zones: defect detectors, asymmetry and offset loop on
    target = '{3, 0, -3};
    if (crz_model_design_zone(USER_DENSITY, SNR_REF, target, seed, zone_words[0]) < 0)
      fail("zone 0 design");
    target = '{2, 1, -3};
    if (crz_model_design_zone(USER_DENSITY, SNR_REF, target, seed, zone_words[1]) < 0)
      fail("zone 1 design");
    zone_words[0][0] = 32'h0440_0804;
    zone_words[0][1] = 32'h0000_0818;
    zone_words[1][0] = 32'h0338_F806;
    zone_words[1][1] = 32'h0000_1014;
    for (int z = 0; z < 2; z++) zone_words[z][12][3:0] = 4'(lms_shift);

    chan = crz_chan_open(1 << 20, LANES, seed);
    void'(crz_chan_set(chan, "user_density", USER_DENSITY));
    void'(crz_chan_set(chan, "snr_db", SNR_REF));
    void'(crz_chan_set(chan, "mr_asymmetry", 0.05));
    model = crz_live_open(LANES);

    cfg.glb = '0;
    cfg.glb.eq_adapt = adapt != 0;
    cfg.chan_rst = 0;
    adc.valid = 0;
    adc.data = '0;
    adc.erase = '0;
    adc.tag = '0;
    set_bank(0, 0);
    set_bank(1, 1);
    repeat (5) @(negedge clk);
    rst_n = 1;

    case (scenario)
      "live": live_sectors();
      "converge": converge();
      "freeze": freeze();
      "defect": defect();
      "accuracy": accuracy_point();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    if (compared < (scenario == "live" ? 4 : scenario == "accuracy" ? accuracy_sectors : 1) *
        SECTOR_CLOCKS)
      fail($sformatf("only %0d clocks compared", compared));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end
endmodule
