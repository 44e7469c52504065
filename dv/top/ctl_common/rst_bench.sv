// Resets at the top ports with reads and writes in flight

module rst_bench #(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    crz_tb_if bus
);
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;
  import crz_tb_pkg::*;
  import crz_rd_dpi_pkg::*;

  localparam int SECTOR_CLOCKS = (SECTOR_BITS + LANES - 1) / LANES;
  localparam int LEAD_CLOCKS = 4;
  localparam int WRITE_HOLD = SECTOR_CLOCKS + 64;
  localparam int READ_HOLD = SECTOR_CLOCKS + LEAD_CLOCKS + 4;
  localparam int ENCODE_WAIT = 1500;
  localparam int HARD_RESET_CLOCKS = 10;
  localparam int HALF_PACKET = SECTOR_WORDS / 2;
  localparam real USER_DENSITY = 2.0;
  localparam real SNR_REF = 23.0;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0010;

  // Sectors on the track before the reset, and the ones read before it
  localparam int TRACK_SECTORS = 5;
  localparam int READ_BEFORE = 3;

  // The reset comes this far into the third read gate, which is less than one decoder job (353
  // clocks plus 442 per iteration) after sector 1 was captured, so sector 1 is still being decoded.
  localparam int RESET_INTO_GATE = 700;

  localparam longint CLOCK_LIMIT = 40 * SECTOR_CLOCKS + 200000;

  bit active = 0;
  crz_tb_env env;
  crz_tb_wr_checker sector_check;
  int model = -1;
  int seed;
  string scenario;
  int errors = 0;

  logic [31:0] zone_image[ZONE_WORDS];
  int unsigned zone_words[64];
  crz_tb_packet written[$];
  longint track_position[$];

  // Model input gating
  int gate_bank = 0;
  int gate_count = 0;
  bit model_gate_seen = 0;
  bit model_chan_rst = 0;
  bit gate_ignored = 0;

  // Port checks
  bit rst_seen_low = 0;
  int port_errors = 0;
  longint handshake_from = -1;
  longint first_handshake = -1;

  function automatic void fail(string message);
    errors++;
    $display("rst_%s: ERROR at clock %0d: %s", scenario, crz_tb_clock(), message);
  endfunction

  function automatic void note(string message);
    $display("rst_%s: clock %0d: %s", scenario, crz_tb_clock(), message);
  endfunction

  // Feed the read model with what the design samples, leaving out an ignored gate
  always @(posedge clk) begin
    byte adc[8];
    bit valid;
    bit start;

    if (model >= 0) begin
      for (int i = 0; i < 8; i++) adc[i] = i < LANES ? byte'($signed(bus.adc_data[i])) : 8'sd0;
      valid = bus.rst_n && !model_chan_rst && bus.rd_gate && !gate_ignored;
      start = valid && !model_gate_seen;
      if (start) begin
        gate_bank = gate_count & 1;
        gate_count++;
      end
      crz_read_port(model, int'(bus.m_axis_rd_tready));
      void'(crz_read_set_next(model, gate_count & 1, 0));
      void'(crz_read_clock(
          model, int'(bus.rst_n), int'(model_chan_rst), int'(valid), int'(start), gate_bank, 0, adc
      ));
      model_gate_seen = valid;
    end
  end

  // Check idle ports in the clock after rst_n is sampled low
  always @(posedge clk) begin
    if (env != null) begin
      if (!bus.rst_n && bus.s_axis_wr_tready) begin
        if (port_errors < 4) fail("s_axis_wr_tready high while rst_n is low");
        port_errors++;
      end
      if (rst_seen_low && (bus.wr_enable || bus.m_axis_rd_tvalid || bus.m_axis_st_tvalid ||
                           bus.pready || bus.irq)) begin
        if (port_errors < 4)
          fail($sformatf(
               "port not idle in reset: wr_enable %0d rd_tvalid %0d st_tvalid %0d pready %0d irq %0d",
               bus.wr_enable,
               bus.m_axis_rd_tvalid,
               bus.m_axis_st_tvalid,
               bus.pready,
               bus.irq
               ));
        port_errors++;
      end
      rst_seen_low <= !bus.rst_n;
    end
  end

  // Record the first write-data handshake from a given clock on
  always @(posedge clk) begin
    if (handshake_from >= 0 && first_handshake < 0 && crz_tb_clock() >= handshake_from &&
        bus.s_axis_wr_tvalid && bus.s_axis_wr_tready)
      first_handshake = crz_tb_clock();
  end

  // Hold offered read data and statuses stable until taken
  logic rd_waiting = 0;
  logic st_waiting = 0;
  logic [AXI_W-1:0] rd_held;
  logic [63:0] st_held;

  always @(posedge clk) begin
    if (active && bus.rst_n && rd_waiting && (!bus.m_axis_rd_tvalid || bus.m_axis_rd_tdata != rd_held)) begin
      if (port_errors < 4) fail("m_axis_rd word changed or withdrawn before it was taken");
      port_errors++;
    end
    if (active && bus.rst_n && st_waiting && (!bus.m_axis_st_tvalid || bus.m_axis_st_tdata != st_held)) begin
      if (port_errors < 4) fail("m_axis_st status changed or withdrawn before it was taken");
      port_errors++;
    end
    rd_waiting <= bus.rst_n && bus.m_axis_rd_tvalid && !bus.m_axis_rd_tready;
    st_waiting <= bus.rst_n && bus.m_axis_st_tvalid && !bus.m_axis_st_tready;
    rd_held <= bus.m_axis_rd_tdata;
    st_held <= bus.m_axis_st_tdata;
  end

  // Zone for the test channel, in both model banks
  task automatic setup();
    int target[3] = '{3, 0, -3};
    int delay;

    env = new(bus, LANES, seed);
    sector_check = new(LANES);
    env.afe.set("user_density", USER_DENSITY);
    env.afe.set("snr_db", SNR_REF);
    env.start();
    env.reset(10);
    repeat (4) @(posedge clk);
    delay = crz_model_design_zone(USER_DENSITY, SNR_REF, target, seed, zone_words);
    if (delay < 0) fail("zone design failed");
    foreach (zone_image[w]) zone_image[w] = zone_words[w];
    note($sformatf("zone 0: target [3 0 -3], equalizer delay %0d", delay));
    load_zone();
  endtask

  task automatic load_zone();
    bit failed;

    void'(crz_read_set_zone(model, 0, zone_words, 0));
    void'(crz_read_set_zone(model, 1, zone_words, 0));
    env.load_zone(0, zone_image, failed);
    if (failed) fail("zone 0 load reported PSLVERR");
  endtask

  function automatic crz_tb_packet new_packet();
    crz_tb_packet packet = new();
    for (int w = 0; w < SECTOR_WORDS; w++) packet.words.push_back($urandom());
    return packet;
  endfunction

  // Write queued packets back to back and note where each lies on the track
  task automatic write_sectors(crz_tb_packet packets[$]);
    int first_new = env.wr_monitor.sectors.size();
    longint rise;

    foreach (packets[s]) begin
      while (packets[s].last_clock < 0) @(posedge clk);
      while (env.clock() < packets[s].last_clock + ENCODE_WAIT) @(posedge clk);
      env.gates.pulse(1, WRITE_HOLD, rise);
      written.push_back(packets[s]);
    end
    repeat (200) @(posedge clk);
    if (env.wr_monitor.sectors.size() != first_new + packets.size())
      fail($sformatf(
           "%0d sectors on the write port, expected %0d",
           env.wr_monitor.sectors.size() - first_new,
           packets.size()
           ));
    for (int s = first_new; s < env.wr_monitor.sectors.size(); s++) begin
      if (sector_check.check(env.wr_monitor.sectors[s], written[s], $sformatf("write %0d", s)) != 0)
        fail($sformatf("sector %0d not written bit-exact", s));
      track_position.push_back(env.wr_monitor.sectors[s].first_clock * LANES);
    end
    note($sformatf("%0d sectors written and checked", packets.size()));
  endtask

  // Raise the read gate of one track sector, optionally leaving it high
  task automatic read_gate(int sector, longint start_clock, longint base, bit hold);
    longint rise = start_clock + (track_position[sector] - longint'(LEAD_CLOCKS * LANES) - base) /
        LANES;
    do @(negedge clk); while (env.clock() + 1 < rise);
    bus.rd_gate = 1;
    note($sformatf("sector %0d: read gate rises at clock %0d, gain code %0d, phase code %0d",
                   sector, rise, bus.afe_gain_code, bus.afe_phase_code));
    if (hold) return;
    repeat (READ_HOLD) @(negedge clk);
    bus.rd_gate = 0;
  endtask

  task automatic read_sectors(int sectors[$]);
    longint start_clock = env.clock() + 20;
    longint base = track_position[sectors[0]] - longint'(LEAD_CLOCKS * LANES) - 10 * LANES;

    env.afe.align(start_clock, real'(base));
    foreach (sectors[s]) read_gate(sectors[s], start_clock, base, 0);
  endtask

  // Compare one read status and its data with the model and the written words
  task automatic check_read(int sector, crz_tb_status item, int seq, ref int packet);
    int unsigned status_words[2];
    int unsigned want_words[1024];
    int info[16];
    crz_status_t got = item.status;
    crz_status_t want;

    if (crz_read_next(model, status_words, want_words, info) != 1) begin
      fail($sformatf("sector %0d: the model has no result", sector));
      return;
    end
    want = crz_status_t'({status_words[1], status_words[0]});
    note($sformatf(
         "sector %0d: seq %0d result %0d iters %0d/%0d, model result %0d iters %0d, frame %0d",
         sector,
         got.seq,
         got.result,
         got.global_iters,
         got.local_iters,
         want.result,
         want.local_iters,
         info[3]
         ));

    // The model numbers gates on its own, so seq is checked apart
    if (got.seq != SEQ_W'(seq)) fail($sformatf("sector %0d: seq %0d, expected %0d", sector, got.seq, seq));
    want.seq = got.seq;
    if (got != want) fail($sformatf("sector %0d: status %016h, model %016h", sector, got, want));

    // A sector that the model cannot frame from the same samples has no data to check
    if (want.result != RESULT_GOOD) begin
      note($sformatf("sector %0d: the model gives result %0d for these samples", sector, want.result));
      if (got.result == RESULT_UNCORRECTABLE) packet++;
      return;
    end
    if (packet >= env.rd_sink.packets.size()) begin
      fail($sformatf("sector %0d: no read data packet", sector));
      return;
    end
    if (env.rd_sink.packets[packet].words.size() != SECTOR_WORDS)
      fail($sformatf(
           "sector %0d: packet of %0d words", sector, env.rd_sink.packets[packet].words.size()));
    for (int w = 0; w < SECTOR_WORDS && w < env.rd_sink.packets[packet].words.size(); w++) begin
      if (env.rd_sink.packets[packet].words[w] != written[sector].words[w] ||
          env.rd_sink.packets[packet].words[w] != want_words[w]) begin
        fail($sformatf(
             "sector %0d word %0d: %08h, written %08h, model %08h",
             sector,
             w,
             env.rd_sink.packets[packet].words[w],
             written[sector].words[w],
             want_words[w]
             ));
        break;
      end
    end
    packet++;
  endtask

  // Wait for a number of statuses in one direction
  task automatic wait_statuses(bit write, int count, int timeout_clocks, ref crz_tb_status got[$]);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
      env.status_sink.select(write, got);
    end while (got.size() < count && waited < timeout_clocks);
    repeat (100) @(posedge clk);
    env.status_sink.select(write, got);
  endtask

  // APB read whose setup phase is in the next clock
  task automatic apb_now(logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata, bit write,
                         output logic [31:0] rdata, output longint done);
    bus.psel = 1;
    bus.penable = 0;
    bus.pwrite = write;
    bus.paddr = addr;
    bus.pwdata = wdata;
    bus.pstrb = 4'hF;
    bus.pprot = '0;
    @(negedge clk);
    bus.penable = 1;
    do @(posedge clk); while (!bus.pready);
    done  = crz_tb_clock();
    rdata = bus.prdata;
    if (bus.pslverr) fail($sformatf("PSLVERR on the access to %04h", addr));
    @(negedge clk);
    env.apb.idle();
  endtask

  // Reads and writes in flight when one reset comes
  task automatic busy_reset(bit soft_reset);
    crz_tb_packet track[$];
    crz_tb_packet half_write;
    crz_tb_packet after_write;
    int taken_before;
    crz_tb_status reads[$];
    crz_tb_status writes[$];
    int unsigned status_words[2];
    int unsigned want_words[1024];
    int info[16];
    int read_sectors_after[$];
    longint start_clock;
    longint base;
    longint third_rise;
    longint done;
    logic [31:0] data;
    int reads_before;
    int writes_before;
    int packet;
    int first_seq;

    for (int s = 0; s < TRACK_SECTORS; s++) begin
      track.push_back(new_packet());
      env.wr_source.send(track[s]);
    end
    write_sectors(track);
    wait_statuses(1, TRACK_SECTORS, 20000, writes);
    writes_before = writes.size();
    if (writes_before != TRACK_SECTORS)
      fail($sformatf("%0d write statuses before the reset, expected %0d", writes_before,
                     TRACK_SECTORS));

    // Read sectors 0 to 2, stall sector 0's packet at half and hold a write packet at half
    half_write = new_packet();
    start_clock = env.clock() + 20;
    base = track_position[0] - longint'(LEAD_CLOCKS * LANES) - 10 * LANES;
    env.afe.align(start_clock, real'(base));
    fork
      begin
        read_gate(0, start_clock, base, 0);
        read_gate(1, start_clock, base, 0);
        env.wr_source.send(half_write);
        read_gate(2, start_clock, base, 1);
        third_rise = env.clock();
      end
      begin
        while (env.rd_sink.current.words.size() < HALF_PACKET) @(posedge clk);
        env.rd_sink.stall_percent = 100;
      end
      begin
        while (env.wr_source.queue.size() == 0 || env.wr_source.index < HALF_PACKET)
          @(posedge clk);
        env.wr_source.gap_percent = 100;
      end
    join
    while (env.clock() < third_rise + RESET_INTO_GATE) @(posedge clk);

    // Everything must be in flight now
    env.status_sink.select(0, reads);
    reads_before = reads.size();
    note($sformatf(
         "before the reset: %0d read words of sector 0 taken, %0d write words accepted, %0d read statuses",
         env.rd_sink.current.words.size(),
         env.wr_source.index,
         reads_before
         ));
    if (env.rd_sink.current.words.size() == 0 || env.rd_sink.current.words.size() >= SECTOR_WORDS)
      fail("the read packet of sector 0 is not half sent");
    if (env.rd_sink.packets.size() != 0) fail("a read packet completed before the reset");
    if (env.wr_source.index == 0 || env.wr_source.queue.size() == 0 ||
        env.wr_source.queue[0] != half_write)
      fail("the write packet is not half accepted");
    if (reads_before != 0) fail("read statuses came out before the reset");
    foreach (env.rd_sink.current.words[w]) begin
      if (env.rd_sink.current.words[w] != written[0].words[w]) begin
        fail($sformatf("sector 0 word %0d: %08h, written %08h", w, env.rd_sink.current.words[w],
                       written[0].words[w]));
        break;
      end
    end

    if (!soft_reset) begin
      // Hard reset with the third read gate held high
      @(negedge clk);
      taken_before = env.rd_sink.current.words.size();
      note($sformatf("reset %0d clocks after the third gate rose", env.clock() - third_rise));
      bus.rst_n = 0;
      gate_ignored = 1;
      note("rst_n low");
      repeat (HARD_RESET_CLOCKS - 1) @(negedge clk);
      env.wr_source.queue.delete();
      env.wr_source.index = 0;
      env.rd_sink.current = new();
      env.rd_sink.stall_percent = 30;
      env.status_sink.statuses.delete();
      gate_count = 0;
      while (crz_read_next(model, status_words, want_words, info) == 1) begin
      end

      // Offer a new packet and an APB read for the first clock after the reset
      after_write = new_packet();
      env.wr_source.gap_percent = 0;
      env.wr_source.send(after_write);
      @(negedge clk);
      handshake_from = env.clock() + 1;
      bus.rst_n = 1;
      apb_now(REG_IRQ_ENABLE, '0, 0, data, done);
      note($sformatf("rst_n high, first APB read done at clock %0d", done));
      if (data != '0) fail($sformatf("IRQ_ENABLE reads %08h after the reset", data));
      first_seq = 0;
    end else begin
      // Soft reset with the third read gate held high
      @(negedge clk);
      taken_before = env.rd_sink.current.words.size();
      note($sformatf("reset %0d clocks after the third gate rose", env.clock() - third_rise));
      apb_now(REG_CONTROL, 32'(1) << CONTROL_CHAN_RESET, 1, data, done);
      model_chan_rst = 1;
      gate_ignored = 1;
      note($sformatf("soft reset written at clock %0d", done));
      env.rd_sink.stall_percent = 30;
      after_write = new_packet();
      env.wr_source.send(after_write);
      while (env.clock() < done + CHAN_RESET_CLOCKS - 2) @(posedge clk);
      env.wr_source.gap_percent = 0;
      while (env.clock() < done + CHAN_RESET_CLOCKS) begin
        @(posedge clk);
        if (bus.s_axis_wr_tready) fail("s_axis_wr_tready high during the soft reset");
      end

      // APB read and write data in the first clock after the soft reset
      @(negedge clk);
      handshake_from = env.clock() + 1;
      apb_now(REG_CONTROL, '0, 0, data, done);
      note($sformatf("first APB read after the soft reset done at clock %0d", done));
      if (data[CONTROL_CHAN_RESET]) fail("CHAN_RESET still set after the soft reset");
      model_chan_rst = 0;
      first_seq = READ_BEFORE;
    end
    repeat (4) @(posedge clk);
    if (first_handshake != handshake_from)
      fail($sformatf(
           "first write-data handshake at clock %0d, expected clock %0d", first_handshake,
           handshake_from));
    else note($sformatf("write data taken in clock %0d, the first after the reset", first_handshake));
    env.wr_source.gap_percent = 30;

    // The held gate falls and gives nothing
    repeat (50) @(negedge clk);
    bus.rd_gate = 0;
    env.gates.rd_fall = env.clock() + 1;
    repeat (4) @(negedge clk);
    gate_ignored = 0;
    if (!soft_reset) load_zone();

    // What the reset owes: nothing after rst_n, ABORTED in gate order after the soft reset
    if (soft_reset) wait_statuses(0, READ_BEFORE, 40000, reads);
    else begin
      repeat (3000) @(posedge clk);
      env.status_sink.select(0, reads);
    end
    if (reads.size() != (soft_reset ? READ_BEFORE : 0))
      fail($sformatf("%0d read statuses after the reset, expected %0d", reads.size(),
                     soft_reset ? READ_BEFORE : 0));
    foreach (reads[i]) begin
      if (reads[i].status.result != RESULT_ABORTED || reads[i].status.seq != SEQ_W'(i))
        fail($sformatf(
             "cut sector %0d: status seq %0d result %0d, expected seq %0d ABORTED",
             i,
             reads[i].status.seq,
             reads[i].status.result,
             i
             ));
      else note($sformatf("cut sector %0d: seq %0d ABORTED", i, reads[i].status.seq));
    end
    if (soft_reset) begin
      void'(crz_read_next(model, status_words, want_words, info));
      void'(crz_read_next(model, status_words, want_words, info));
      if (env.rd_sink.packets.size() != 1) begin
        fail($sformatf("%0d read packets after the soft reset, expected the padded one",
                       env.rd_sink.packets.size()));
      end else begin
        crz_tb_packet padded = env.rd_sink.packets[0];
        int own = 0;
        int problems = 0;

        // Words already queued at the reset are the sector's own, zeros follow to the end
        while (own < padded.words.size() && own < SECTOR_WORDS &&
               padded.words[own] == written[0].words[own])
          own++;
        if (own < taken_before)
          fail($sformatf("padded packet word %0d: %08h, written %08h", own, padded.words[own],
                         written[0].words[own]));
        for (int w = own; w < padded.words.size(); w++) begin
          if (padded.words[w] != 0) begin
            if (problems == 0)
              fail($sformatf("padded packet word %0d: %08h, expected zero padding", w,
                             padded.words[w]));
            problems++;
          end
        end
        if (padded.words.size() != SECTOR_WORDS)
          fail($sformatf("padded packet of %0d words", padded.words.size()));
        note($sformatf(
             "padded packet: %0d words, %0d taken before the reset, %0d of the sector's own, %0d bad pad words",
             padded.words.size(),
             taken_before,
             own,
             problems
             ));
        env.rd_sink.packets.delete();
      end
    end else if (env.rd_sink.packets.size() != 0) begin
      fail($sformatf("%0d read packets after rst_n", env.rd_sink.packets.size()));
    end
    if (crz_read_next(model, status_words, want_words, info) == 1)
      fail("the model holds a sector that the reset should have cut");

    // The packet offered at the reset end is written by the next gate
    begin
      crz_tb_packet next[$];
      next.push_back(after_write);
      write_sectors(next);
    end
    wait_statuses(1, (soft_reset ? writes_before : 0) + 1, 20000, writes);
    if (writes.size() != (soft_reset ? writes_before : 0) + 1 || writes[$].status.result != RESULT_GOOD ||
        writes[$].status.seq != SEQ_W'(soft_reset ? writes_before : 0))
      fail($sformatf(
           "%0d write statuses, last seq %0d result %0d",
           writes.size(),
           writes.size() != 0 ? writes[$].status.seq : 0,
           writes.size() != 0 ? writes[$].status.result : 0
           ));
    else note($sformatf("write after the reset: seq %0d GOOD", writes[$].status.seq));

    // Sectors after the reset decode, including the one written after it
    read_sectors_after = '{3, 4, TRACK_SECTORS};
    read_sectors('{3, 4});
    read_sectors('{TRACK_SECTORS});
    wait_statuses(0, (soft_reset ? READ_BEFORE : 0) + 3, 200000, reads);
    if (reads.size() != (soft_reset ? READ_BEFORE : 0) + 3)
      fail($sformatf("%0d read statuses in all, expected %0d", reads.size(),
                     (soft_reset ? READ_BEFORE : 0) + 3));
    packet = 0;
    for (int i = 0; i < 3 && (soft_reset ? READ_BEFORE : 0) + i < reads.size(); i++)
      check_read(read_sectors_after[i], reads[(soft_reset ? READ_BEFORE : 0)+i], first_seq + i, packet);
    if (packet != env.rd_sink.packets.size())
      fail($sformatf("%0d read packets, expected %0d", env.rd_sink.packets.size(), packet));
  endtask

  task run_bench(output int problems);
    active = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "hard";
    void'($urandom(seed));
    model = crz_read_open(LANES);
    $display("rst_%s: %0d lanes, seed %0d", scenario, LANES, seed);

    setup();
    case (scenario)
      "hard": busy_reset(0);
      "soft": busy_reset(1);
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    if (port_errors != 0) fail($sformatf("%0d idle-port errors", port_errors));
    problems = errors;
  endtask
endmodule
