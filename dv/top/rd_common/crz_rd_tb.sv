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
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_RETAIN_RELEASE = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_REDECODE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_RETAIN_STATUS = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_CTRL = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_BASE = 16'h0100;
  localparam int CONTROL_REDECODE_ALLOWED = 5;
  localparam int IRQ_REDECODE_REFUSED = 8;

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
  real read_snr;
  int model_pending = 0;

  // Zone images and written sectors
  logic [31:0] zone_image[2][64];
  int unsigned zone_words[64];
  crz_tb_packet written[$];
  longint track_position[$];

  // Per-gate settings the checker reads
  int gate_bank = 0;
  int gate_count = 0;
  real sector_snr[int];
  int sector_retry[int];
  bit allow_uncorrectable[int];
  bit expect_uncorrectable[int];
  int retry_mode = 0;
  int gate_retry = 0;
  bit never_uncorrectable = 0;
  int model_info[$];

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
        gate_retry = retry_mode;
        gate_count++;
      end
      crz_read_port(model, int'(bus.m_axis_rd_tready));
      model_pending = crz_read_clock(
          model, int'(bus.rst_n), 0, int'(bus.rst_n && bus.rd_gate), start, gate_bank, gate_retry, adc
      );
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
      if (sector_retry.exists(s)) set_retry(sector_retry[s]);
      do @(negedge clk); while (env.clock() + 1 < rise);
      if (s == noisy_sector) env.afe.set("snr_db", noisy_snr);
      else if (sector_snr.exists(s)) env.afe.set("snr_db", sector_snr[s]);
      else env.afe.set("snr_db", read_snr);
      bus.rd_gate = 1;
      repeat (READ_HOLD) @(negedge clk);
      bus.rd_gate = 0;
      env.afe.set("snr_db", read_snr);
    end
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

      if (crz_read_next(model, status_words, want_words, info) != 1) begin
        fail($sformatf("sector %0d: the model has no result", sector));
        continue;
      end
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

      // A pass cut at its stop time is checked by its result only
      if (!exact || (got.result == RESULT_UNCORRECTABLE && allow_uncorrectable.exists(sector))) begin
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
    crz_tb_status statuses[$];
    int overruns = 0;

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

  // Some first passes fail at the read SNR and the second global iteration converges
  task automatic replay();
    crz_tb_status statuses[$];
    int second = 0;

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

    reg_write(REG_CONTROL, 32'(1) << CONTROL_REDECODE_ALLOWED);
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
    if (fewest < 4) fail($sformatf("a second pass got %0d iterations, at least 4 required", fewest));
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
    int info[16];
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
    if (!$value$plusargs("snr=%f", read_snr)) read_snr = SNR_REF;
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
      "replay": replay();
      "extended_caps": extended_caps();
      "retry_modes": retry_modes();
      "redecode": redecode();
      "erasure_spread": erasure_spread();
      "deadline": deadline();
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
