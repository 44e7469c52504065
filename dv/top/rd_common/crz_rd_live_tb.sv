// Live read path against the clock-by-clock model

module crz_rd_live_tb;
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;
  import crz_rd_dpi_pkg::*;

  parameter int unsigned LANES = 8;

  localparam int SECTOR_CLOCKS = (SECTOR_BITS + LANES - 1) / LANES;
  localparam real USER_DENSITY = 2.0;
  localparam real SNR_REF = 23.0;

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
    int image[21];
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
    for (int j = 0; j < EQ_TAPS; j++) value.eq.taps[j] = EQ_TAP_W'(field(w[2+j], 0, 10));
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
        for (int j = 0; j < EQ_TAPS; j++)
        if (int'($signed(taps[j])) != result[94+j])
          fail($sformatf("tap %0d is %0d, model %0d", j, $signed(taps[j]), result[94+j]));
        if (fe.valid || eq.valid || dec.valid) compared++;
      end
    end
  end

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
  task automatic read_sector(int position, int bank, int zone, int gap);
    byte samples[8];

    @(negedge clk);
    crz_chan_read_begin(chan, real'(position - 4 * LANES));
    for (int n = 0; n < SECTOR_CLOCKS + 4 + gap; n++) begin
      crz_chan_clock(chan, 128, 0, samples);
      for (int i = 0; i < LANES; i++) adc.data[i] = samples[i][ADC_W-1:0];
      adc.valid = n < SECTOR_CLOCKS + 4;
      adc.erase = '0;
      adc.tag.start = n == 0;
      adc.tag.bank = bank[0];
      adc.tag.zone = ZONE_W'(zone);
      adc.tag.retry = RETRY_NORMAL;
      @(negedge clk);
    end
  endtask

  initial begin
    int target[3];
    model = -1;
    rst_n = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("live path lockstep, %0d lanes, seed %0d", LANES, seed);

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

    chan = crz_chan_open(1 << 20, LANES, seed);
    void'(crz_chan_set(chan, "user_density", USER_DENSITY));
    void'(crz_chan_set(chan, "snr_db", SNR_REF));
    void'(crz_chan_set(chan, "mr_asymmetry", 0.05));
    model = crz_live_open(LANES);

    cfg.glb = '0;
    cfg.chan_rst = 0;
    adc.valid = 0;
    adc.data = '0;
    adc.erase = '0;
    adc.tag = '0;
    set_bank(0, 0);
    set_bank(1, 1);
    repeat (5) @(negedge clk);
    rst_n = 1;

    // Three sectors: clean, with a defect, with an asperity across mark A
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

    if (compared < 4 * SECTOR_CLOCKS) fail($sformatf("only %0d clocks compared", compared));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end
endmodule
