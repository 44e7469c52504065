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

  logic clk = 0;
  always #1 clk = ~clk;

  crz_tb_if bus (.clk(clk));
  crz_tb_dut #(.LANES(LANES)) dut (.bus(bus));

  crz_tb_env env;
  int model;
  int seed;
  int sectors;
  string scenario;
  int errors = 0;

  // Zone images and written sectors
  logic [31:0] zone_image[2][64];
  int unsigned zone_words[64];
  crz_tb_packet written[$];
  longint track_position[$];

  // Per-gate settings the checker reads
  int gate_bank = 0;
  int gate_count = 0;
  bit allow_overrun = 0;
  bit allow_uncorrectable[int];
  bit expect_uncorrectable[int];

  // Feed the model with what the design samples
  bit rd_gate_seen = 0;
  always @(posedge clk) begin
    byte adc[8];
    int start;

    if (model >= 0) begin
      for (int i = 0; i < 8; i++) adc[i] = i < LANES ? byte'($signed(bus.adc_data[i])) : 8'sd0;
      start = bus.rst_n && bus.rd_gate && !rd_gate_seen;
      if (start) begin
        gate_bank = gate_count & 1;
        gate_count++;
      end
      void'(crz_read_clock(
          model, int'(bus.rst_n), 0, int'(bus.rst_n && bus.rd_gate), start, gate_bank, 0, adc
      ));
      rd_gate_seen = bus.rst_n && bus.rd_gate;
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("TEST FAILED: %s", message);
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

  // Write sectors back to back and record where each one lies on the track
  task automatic write_sectors(int count);
    int sectors_before = env.wr_monitor.sectors.size();
    int done_before = env.wr_source.done.size();
    longint rise;

    for (int s = 0; s < count; s++) begin
      crz_tb_packet packet = new();
      for (int w = 0; w < SECTOR_WORDS; w++) packet.words.push_back($urandom());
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

  // Read sectors first to last, the gate opening LEAD_CLOCKS sectors_before each sector
  task automatic read_sectors(int first, int count, int noisy_sector = -1, real noisy_snr = 0.0);
    longint start_clock = env.clock() + 20;
    longint base;
    longint rise;

    if (track_position.size() < first + count) begin
      fail($sformatf(
           "only %0d sectors on the track, %0d to read", track_position.size(), first + count));
      return;
    end
    base = track_position[first] - longint'(LEAD_CLOCKS * LANES) - 10 * LANES;

    env.afe.align(start_clock, real'(base));
    for (int s = first; s < first + count; s++) begin
      rise = start_clock + (track_position[s] - longint'(LEAD_CLOCKS * LANES) - base) / LANES;
      do @(negedge clk); while (env.clock() + 1 < rise);
      if (s == noisy_sector) env.afe.set("snr_db", noisy_snr);
      bus.rd_gate = 1;
      repeat (READ_HOLD) @(negedge clk);
      bus.rd_gate = 0;
      if (s == noisy_sector) env.afe.set("snr_db", SNR_REF);
    end
  endtask

  // Compare each read status and packet with the model, in gate order
  task automatic check_reads(int first, int count, int timeout_clocks);
    crz_tb_status statuses[$];
    int unsigned status_words[2];
    int unsigned want_words[1024];
    int info[8];
    int packet = 0;
    int waited = 0;

    do begin
      @(posedge clk);
      waited++;
      env.status_sink.select(0, statuses);
    end while (statuses.size() < count && waited < timeout_clocks);
    if (statuses.size() != count)
      fail($sformatf("%0d read statuses, expected %0d", statuses.size(), count));

    for (int s = 0; s < statuses.size() && s < count; s++) begin
      crz_status_t got = statuses[s].status;
      crz_status_t want;
      int sector = first + s;

      if (crz_read_next(model, status_words, want_words, info) != 1) begin
        fail($sformatf("sector %0d: the model has no result", sector));
        continue;
      end
      want = crz_status_t'({status_words[1], status_words[0]});
      $display(
          "sector %0d: status seq %0d result %0d iters %0d/%0d corrected %0d erased %0d, model result %0d iters %0d corrected %0d erased %0d frame %0d sync A %0d B %0d",
          sector, got.seq, got.result, got.global_iters, got.local_iters, got.corrected_bits,
          got.erased_bits, want.result, want.local_iters, want.corrected_bits, want.erased_bits,
          info[3], info[4], info[5]);

      // Overrun in place of the model's result when a stall allows it
      if (allow_overrun && got.result == RESULT_OVERRUN) begin
        if (got.seq != want.seq || got.global_iters != 0 || got.local_iters != 0)
          fail($sformatf("sector %0d: overrun status fields wrong", sector));
        continue;
      end

      if (expect_uncorrectable.exists(sector) && got.result == RESULT_GOOD)
        fail($sformatf("sector %0d: reported GOOD, expected never GOOD", sector));

      // Sectors that went around twice or were stopped are checked by their result only
      if (got.global_iters == 2 || (got.result == RESULT_UNCORRECTABLE && allow_uncorrectable.exists(
              sector
          ))) begin
        if (got.result != RESULT_UNCORRECTABLE && got.result != RESULT_GOOD)
          fail($sformatf("sector %0d: result %0d", sector, got.result));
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
          if (got.result == RESULT_GOOD && data != written[sector].words[w]) begin
            fail(
                $sformatf(
                "sector %0d word %0d: %08h, written %08h", sector, w, data, written[sector].words[w]
                ));
            break;
          end
          if (got.global_iters != 2 && got == want && data != want_words[w]) begin
            fail($sformatf("sector %0d word %0d: %08h, model %08h", sector, w, data, want_words[w]
                 ));
            break;
          end
        end
        packet++;
      end
    end
    if (packet != env.rd_sink.packets.size())
      fail($sformatf("%0d read packets, %0d expected", env.rd_sink.packets.size(), packet));
  endtask

  task automatic setup(int zones);
    env = new(bus, LANES, seed);
    env.afe.set("user_density", USER_DENSITY);
    env.afe.set("snr_db", SNR_REF);
    env.start();
    env.reset(10);
    repeat (4) @(posedge clk);
    design_zone(0, 3, 0, -3);
    if (zones > 1) design_zone(1, 2, 1, -3);
    model_zone(0, 0);
    model_zone(1, 0);
    load_zone(0);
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
  endtask

  task automatic sync_late();
    set_field(0, 27, 0, 8, 0);
    set_field(0, 27, 8, 8, 0);
    reload_zone();
    write_sectors(sectors);
    read_sectors(0, sectors);
    check_reads(0, sectors, 200000);
  endtask

  task automatic overrun();
    allow_overrun = 1;
    write_sectors(sectors);
    env.rd_sink.stall_percent = 100;
    read_sectors(0, sectors);
    env.rd_sink.stall_percent = 30;
    check_reads(0, sectors, 300000);
    begin
      crz_tb_status statuses[$];
      int overruns = 0;
      env.status_sink.select(0, statuses);
      foreach (statuses[i]) if (statuses[i].status.result == RESULT_OVERRUN) overruns++;
      $display("overrun: %0d of %0d sectors reported OVERRUN", overruns, sectors);
      if (overruns == 0) fail("a read data stall over all sectors gave no overrun");
    end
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

  task automatic hard_reset();
    crz_tb_status statuses[$];
    int unsigned status_words[2];
    int unsigned want_words[1024];
    int info[8];
    int reported;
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
            while (gate_count < sectors || !bus.rd_gate) @(posedge clk);
            repeat (SECTOR_CLOCKS / 2) @(posedge clk);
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
    repeat (8) @(negedge clk);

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

    // Check what came out before the reset and drop the rest of the model's queue
    check_reads(0, reported, 10);
    while (crz_read_next(model, status_words, want_words, info) == 1);

    // A normal sector after the reset numbers its gate from 0
    env.rd_sink.packets.delete();
    env.rd_sink.current = new();
    env.status_sink.statuses.delete();
    gate_count = 0;
    reload_zone();
    read_sectors(0, 1);
    check_reads(0, 1, 100000);
    env.status_sink.select(0, statuses);
    if (statuses.size() == 1 && statuses[0].status.seq != 0)
      fail($sformatf("first sector after reset has seq %0d", statuses[0].status.seq));
  endtask

  initial begin
    model = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "back_to_back";
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 4;
    model = crz_read_open(LANES);
    $display("%s, %0d lanes, seed %0d, user density %0.2f, SNR %0.1f dB", scenario, LANES, seed,
             USER_DENSITY, SNR_REF);

    setup(scenario == "zone_switch" ? 2 : 1);
    case (scenario)
      "back_to_back": back_to_back();
      "uncorrectable": uncorrectable();
      "throughput": throughput();
      "erasure_burst": erasure_burst();
      "asperity_sync_a": asperity_sync_a();
      "sync_late": sync_late();
      "overrun": overrun();
      "zone_switch": zone_switch();
      "hard_reset": hard_reset();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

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
