// Channel control at the top ports

module ctl_bench #(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    crz_tb_if bus
);
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;
  import crz_tb_pkg::*;

  localparam int unsigned SECTOR_CLOCKS = (SECTOR_BITS + LANES - 1) / LANES;
  localparam int unsigned GATE_EXTRA = 32;
  localparam int unsigned WRITE_HOLD = SECTOR_CLOCKS + GATE_EXTRA;
  localparam int unsigned ENCODE_WAIT = 1500;
  localparam int unsigned SHORT_READ = 30;
  localparam longint CLOCK_LIMIT = 12 * SECTOR_CLOCKS + 100000;

  // Register map beyond the environment's own
  localparam logic [APB_ADDR_W-1:0] REG_RETRY = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_CTRL = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_HIST = 16'h0140;
  localparam int STAT_COUNTERS = 12;
  localparam int STAT_DEFECTS = 7;
  localparam int HIST_BINS = 16;
  localparam int IRQ_CAUSES = 12;
  localparam int IRQ_SYNC_MISSED = 1;
  localparam int IRQ_GATE_OVERLAP = 5;
  localparam int IRQ_DEFECT = 9;
  localparam int IRQ_SNAPSHOT_DONE = 10;
  localparam int IRQ_ZONE_LOADED = 11;
  localparam logic [31:0] PRECOMP_ON = 32'(1) << CONTROL_PRECOMP_ENABLE;
  localparam logic [31:0] CHAN_RESET_ON = 32'(1) << CONTROL_CHAN_RESET;

  typedef struct {
    string name;
    bit write;
    int seq;
    crz_result_e result;
    int zone;
    bit check_zone;
  } expect_t;

  typedef struct {
    string name;
    longint rise;
    int packet;
    byte unsigned codes[8];
    int enable;
    bit full;
  } write_case_t;

  crz_tb_env env;
  crz_tb_wr_checker sector_check;
  crz_tb_packet packets[$];
  expect_t expected[$];
  write_case_t writes[$];
  string scenario;
  int seed;
  int failures;
  int read_seq;
  int write_seq;
  longint latency;

  // Port checks around resets
  bit rst_seen_low;
  bit quiet;
  bit armed;
  int idle_errors;

  // Fail with a message
  function automatic void fail(string text);
    $display("ctl_%s: ERROR at clock %0d: %s", scenario, crz_tb_clock(), text);
    failures++;
  endfunction

  function automatic void note(string text);
    $display("ctl_%s: clock %0d: %s", scenario, crz_tb_clock(), text);
  endfunction

  // Check the idle port values in every clock after rst_n was sampled low
  always @(posedge clk) begin
    if (env != null) begin
      if (!bus.rst_n && (bus.pready || bus.s_axis_wr_tready)) begin
        if (idle_errors < 4)
          fail($sformatf(
               "pready %0d tready %0d while rst_n is low", bus.pready, bus.s_axis_wr_tready));
        idle_errors++;
      end
      if (rst_seen_low || quiet) begin
        if (bus.wr_enable || bus.wr_nrz != '0 || bus.wr_precomp != '0 || bus.m_axis_rd_tvalid ||
            bus.m_axis_st_tvalid || bus.irq || bus.afe_gain_code != GAIN_CODE_NOMINAL ||
            bus.afe_phase_code != '0 || (rst_seen_low && bus.pready)) begin
          if (idle_errors < 4)
            fail($sformatf(
                 "%s port not idle: wr_enable %0d rd_tvalid %0d st_tvalid %0d pready %0d irq %0d gain %0d phase %0d",
                 rst_seen_low ? "reset" : "post-reset",
                 bus.wr_enable,
                 bus.m_axis_rd_tvalid,
                 bus.m_axis_st_tvalid,
                 bus.pready,
                 bus.irq,
                 bus.afe_gain_code,
                 bus.afe_phase_code
                 ));
          idle_errors++;
        end
      end
      if (armed && !bus.wr_enable && (bus.wr_nrz != '0 || bus.wr_precomp != '0))
        fail($sformatf(
             "write bits %02h codes %06h while wr_enable is low (rst_n %0d)",
             bus.wr_nrz,
             bus.wr_precomp,
             bus.rst_n
             ));
      rst_seen_low <= !bus.rst_n;
      if (!bus.rst_n) armed <= 1;
    end
  end

  // APB access whose setup phase is driven at the current negedge; returns the access clock
  task automatic apb_now(input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [31:0] wdata, output logic [31:0] rdata, output bit error,
                         output longint done);
    int waited = 0;

    bus.psel = 1;
    bus.penable = 0;
    bus.pwrite = write;
    bus.paddr = addr;
    bus.pwdata = wdata;
    bus.pstrb = 4'hF;
    bus.pprot = '0;
    @(negedge clk);
    bus.penable = 1;
    forever begin
      @(posedge clk);
      if (bus.pready) break;
      waited++;
      if (waited > 100) begin
        fail($sformatf("APB access to %04h never completed", addr));
        break;
      end
    end
    done  = crz_tb_clock();
    rdata = bus.prdata;
    error = bus.pslverr;
    @(negedge clk);
    env.apb.idle();
  endtask

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit error;
    env.apb.write(addr, data, error);
    if (error) fail($sformatf("pslverr on write of %04h", addr));
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    env.apb.read(addr, data, error);
    if (error) fail($sformatf("pslverr on read of %04h", addr));
  endtask

  task automatic reg_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] mask, logic [31:0] want,
                            string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (want & mask))
      fail($sformatf(
           "%s: read %08h from %04h, expected %08h under mask %08h", what, data, addr, want, mask));
  endtask

  // Queue a packet of random words and return its index
  function automatic int send();
    crz_tb_packet packet = new();
    for (int w = 0; w < SECTOR_WORDS; w++) packet.words.push_back($urandom());
    packets.push_back(packet);
    env.wr_source.send(packet);
    return packets.size() - 1;
  endfunction

  task automatic wait_sent(int index);
    while (packets[index].last_clock < 0) env.wait_clocks(1);
  endtask

  function automatic void expect_status(string name, bit write, crz_result_e result, int zone,
                                        bit check_zone);
    expect_t item;
    item.name  = name;
    item.write = write;
    if (write) begin
      item.seq = write_seq;
      write_seq++;
    end else begin
      item.seq = read_seq;
      read_seq++;
    end
    item.result = result;
    item.zone = zone;
    item.check_zone = check_zone;
    expected.push_back(item);
  endfunction

  function automatic void expect_write(string name, longint rise, int packet, bit full);
    write_case_t item;
    item.name   = name;
    item.rise   = rise;
    item.packet = packet;
    item.codes  = sector_check.precomp_table;
    item.enable = sector_check.enable;
    item.full   = full;
    writes.push_back(item);
  endfunction

  // Write gate that should write a whole sector
  task automatic good_write(string name, int packet, int zone);
    longint rise;
    wait_sent(packet);
    env.wait_clocks(ENCODE_WAIT);
    env.gates.pulse(1, WRITE_HOLD, rise);
    note($sformatf("%s: write gate rose at clock %0d", name, rise));
    expect_write(name, rise, packet, 1);
    expect_status(name, 1, RESULT_GOOD, zone, 1);
  endtask

  // Random precompensation table into the checker and a zone image
  function automatic void random_table(ref logic [31:0] image[ZONE_WORDS]);
    image = ZONE_DEFAULTS;
    for (int i = 0; i < 8; i++) begin
      sector_check.precomp_table[i] = 8'($urandom_range(7));
      image[ZONE_WORD_PRECOMP][3*i+:3] = sector_check.precomp_table[i][2:0];
    end
  endfunction

  task automatic load_zone(int zone, logic [31:0] image[ZONE_WORDS]);
    bit error;
    env.load_zone(zone, image, error);
    if (error) fail($sformatf("pslverr while loading zone %0d", zone));
  endtask

  // Drop everything the source holds; only safe while tready is low
  task automatic flush_source();
    @(posedge clk);
    if (bus.s_axis_wr_tready) fail("tready high while the source is flushed");
    env.wr_source.queue.delete();
    env.wr_source.index = 0;
    env.wr_source.idle();
  endtask

  // Wait for every expected status, then compare them in gate order
  task automatic check_statuses();
    crz_tb_status got[$];

    wait_statuses();
    env.wait_clocks(250);

    for (int direction = 0; direction < 2; direction++) begin
      int index = 0;
      env.status_sink.select(direction[0], got);
      foreach (expected[i]) begin
        crz_status_t st;
        if (expected[i].write != direction[0]) continue;
        if (index >= got.size()) begin
          fail($sformatf("%s: no status", expected[i].name));
          index++;
          continue;
        end
        st = got[index].status;
        if (st.seq != SEQ_W'(expected[i].seq) || st.result != expected[i].result ||
            (expected[i].check_zone && st.zone != ZONE_W'(expected[i].zone)))
          fail($sformatf(
               "%s: status seq %0d zone %0d result %0d at clock %0d, expected seq %0d zone %0d result %0d",
               expected[i].name,
               st.seq,
               st.zone,
               st.result,
               got[index].clock,
               expected[i].seq,
               expected[i].zone,
               expected[i].result
               ));
        else
          note($sformatf(
               "%s: %s status seq %0d result %0d zone %0d",
               expected[i].name,
               direction ? "write" : "read",
               st.seq,
               st.result,
               st.zone
               ));
        if (st.result != RESULT_GOOD && st.result != RESULT_UNCORRECTABLE && st.global_iters != '0)
          fail($sformatf(
               "%s: global_iters %0d on a sector without data", expected[i].name, st.global_iters));
        if (direction == 1 && (st.retained || st.global_iters != '0 || st.local_iters != '0 ||
                               st.erased_bits != '0 || st.corrected_bits != '0))
          fail($sformatf("%s: write status with nonzero read fields", expected[i].name));
        index++;
      end
      if (got.size() != index) begin
        fail($sformatf(
             "%0d %s statuses, expected %0d", got.size(), direction ? "write" : "read", index));
        foreach (got[i])
        note($sformatf(
             "%s status %0d: seq %0d zone %0d result %0d at clock %0d",
             direction ? "write" : "read",
             i,
             got[i].status.seq,
             got[i].status.zone,
             got[i].status.result,
             got[i].clock
             ));
      end
    end
  endtask

  // Written bits must be a prefix of the packet's sector
  function automatic int check_prefix(crz_tb_written sector, write_case_t item);
    int unsigned words[SECTOR_WORDS];
    byte unsigned want_nrz[SECTOR_BITS];
    byte unsigned want_precomp[SECTOR_BITS];
    int problems = 0;

    foreach (words[i]) words[i] = packets[item.packet].words[i];
    crz_model_write_sector(words, item.codes, item.enable, want_nrz, want_precomp);
    for (int j = 0; j < sector.nrz.size() && j < SECTOR_BITS; j++) begin
      if (sector.nrz[j] != want_nrz[j] || sector.precomp[j] != want_precomp[j]) begin
        if (problems == 0)
          $display(
              "%s: bit %0d: nrz %0d precomp %0d, expected %0d %0d",
              item.name,
              j,
              sector.nrz[j],
              sector.precomp[j],
              want_nrz[j],
              want_precomp[j]
          );
        problems++;
      end
    end
    return problems;
  endfunction

  // Compare every written run with its gate's packet
  function automatic void check_writes();
    int matched = 0;

    latency = -1;
    foreach (writes[i]) begin
      crz_tb_written sector = null;
      int problems;

      foreach (env.wr_monitor.sectors[s])
      if (env.wr_monitor.sectors[s].gate_clock == writes[i].rise)
        sector = env.wr_monitor.sectors[s];
      if (sector == null) begin
        fail($sformatf("%s: nothing written", writes[i].name));
        continue;
      end
      matched++;
      if (!writes[i].full) begin
        problems = check_prefix(sector, writes[i]);
        if (problems != 0) fail($sformatf("%s: %0d bits differ", writes[i].name, problems));
        else
          note($sformatf(
               "%s: %0d bits written before the cut, all match", writes[i].name, sector.nrz.size()
               ));
        continue;
      end
      sector_check.precomp_table = writes[i].codes;
      sector_check.enable = writes[i].enable;
      problems = sector_check.check(sector, packets[writes[i].packet], writes[i].name);
      if (latency < 0) latency = sector.first_clock - writes[i].rise;
      if (sector.first_clock - writes[i].rise != latency) begin
        fail($sformatf(
             "%s: gate-to-write latency %0d, first sector had %0d",
             writes[i].name,
             sector.first_clock - writes[i].rise,
             latency
             ));
      end
      if (problems != 0)
        fail($sformatf("%s: %0d problems in the written sector", writes[i].name, problems));
      else
        note($sformatf(
             "%s: packet %0d written bit-exact at clock %0d, latency %0d",
             writes[i].name,
             writes[i].packet,
             sector.first_clock,
             sector.first_clock - writes[i].rise
             ));
    end
    if (env.wr_monitor.sectors.size() != matched)
      fail($sformatf(
           "%0d write runs on the port, expected %0d", env.wr_monitor.sectors.size(), matched));
  endfunction


  // Raise or lower a gate at a negedge, keeping the minimum low time
  task automatic gate_on(bit write, output longint rise);
    longint fall = write ? env.gates.wr_fall : env.gates.rd_fall;
    while (crz_tb_clock() + 1 - fall < longint'(GATE_GAP_MIN)) @(posedge clk);
    @(negedge clk);
    if (write) bus.wr_gate = 1;
    else bus.rd_gate = 1;
    rise = crz_tb_clock() + 1;
  endtask

  function automatic void gate_drop(bit write);
    if (write) begin
      bus.wr_gate = 0;
      env.gates.wr_fall = crz_tb_clock() + 1;
    end else begin
      bus.rd_gate = 0;
      env.gates.rd_fall = crz_tb_clock() + 1;
    end
  endfunction

  task automatic gate_off(bit write);
    @(negedge clk);
    gate_drop(write);
  endtask

  task automatic pulse(bit write, int unsigned clocks, output longint rise);
    gate_on(write, rise);
    repeat (clocks) @(negedge clk);
    gate_drop(write);
  endtask

  // Full-length read gate over an unwritten track
  task automatic blank_read(string name, int zone);
    longint rise;
    pulse(0, SECTOR_CLOCKS + 8, rise);
    note($sformatf("%s: read gate rose at clock %0d", name, rise));
    expect_status(name, 0, RESULT_SYNC_MISSED, zone, 1);
  endtask

  task automatic write_table(int zone, logic [31:0] image[ZONE_WORDS]);
    for (int w = 0; w < ZONE_WORDS; w++)
      reg_write(REG_ZONE_TABLE + APB_ADDR_W'(zone * 'h100 + 4 * w), image[w]);
  endtask

  task automatic wait_loaded();
    logic [31:0] status;
    do reg_read(REG_ZONE_STATUS, status); while (status[ZONE_STATUS_LOADING]);
  endtask

  // Wait until every expected status has been taken from the port
  task automatic wait_statuses();
    crz_tb_status got[$];
    int want_reads = 0;
    int want_writes = 0;

    foreach (expected[i])
      if (expected[i].write) want_writes++;
      else want_reads++;
    for (int t = 0; t < 2 * SECTOR_CLOCKS; t++) begin
      env.status_sink.select(0, got);
      if (got.size() >= want_reads) begin
        env.status_sink.select(1, got);
        if (got.size() >= want_writes) break;
      end
      env.wait_clocks(1);
    end
    env.wait_clocks(50);
  endtask

  // Hard reset with a sector being written and an overlapping read gate
  task automatic run_reset();
    logic [31:0] image[ZONE_WORDS];
    logic [31:0] data;
    longint rise;
    longint done;
    bit error;
    int first;
    int cut;

    note("loading zone 0 with random precompensation");
    random_table(image);
    sector_check.enable = 1;
    reg_write(REG_CONTROL, PRECOMP_ON);
    reg_write(REG_IRQ_ENABLE, 32'hFFF);
    load_zone(0, image);

    // Write a sector while the next packet arrives slowly
    first = send();
    wait_sent(first);
    env.wait_clocks(ENCODE_WAIT);
    gate_on(1, rise);
    note($sformatf("write gate rose at clock %0d", rise));
    expect_write("cut by reset", rise, first, 0);
    env.wr_source.gap_percent = 70;
    cut = send();
    env.wait_clocks(600);
    gate_on(0, rise);
    note($sformatf("overlapping read gate rose at clock %0d", rise));
    env.wait_clocks(300);
    if (packets[cut].first_clock < 0 || packets[cut].last_clock >= 0)
      fail("second packet is not in flight at the reset");

    // Assert rst_n with both gates high
    @(negedge clk);
    bus.rst_n = 0;
    note("rst_n low");
    flush_source();
    repeat (10) @(negedge clk);
    env.status_sink.statuses.delete();
    read_seq = 0;
    write_seq = 0;

    // Release reset with an APB read in the same clock
    bus.rst_n = 1;
    quiet = 1;
    apb_now(0, REG_IRQ_ENABLE, '0, data, error, done);
    note($sformatf("first APB read completed at clock %0d", done));
    if (error || data != '0)
      fail($sformatf("IRQ_ENABLE read %08h pslverr %0d in the first clock after reset", data, error
           ));
    apb_now(1, REG_CONTROL, PRECOMP_ON, data, error, done);
    if (error) fail("pslverr on CONTROL write after reset");
    reg_expect(REG_CONTROL, 32'h13F, PRECOMP_ON, "CONTROL read-back");
    reg_expect(REG_IRQ_STATUS, 32'hFFF, '0, "IRQ_STATUS after reset");
    reg_expect(REG_ZONE_STATUS, '1, '0, "ZONE_STATUS after reset");
    reg_expect(REG_NEXT_ZONE, '1, '0, "NEXT_ZONE after reset");

    // Banks are back at their defaults, so no code is set
    foreach (sector_check.precomp_table[i]) sector_check.precomp_table[i] = 0;
    env.wr_source.gap_percent = 30;
    first = send();
    env.wait_clocks(400);
    gate_off(1);
    gate_off(0);
    note("gates held across the reset fell");
    env.wait_clocks(20);
    quiet = 0;
    good_write("after reset", first, 0);
    check_statuses();
  endtask

  // Soft channel reset during a write and during a read
  task automatic run_soft_reset();
    logic [31:0] image[ZONE_WORDS];
    logic [31:0] data;
    longint rise;
    longint done;
    bit error;
    int packet;
    int partial;
    int kept;

    note("loading zone 0 with random precompensation");
    random_table(image);
    sector_check.enable = 1;
    reg_write(REG_CONTROL, PRECOMP_ON);
    load_zone(0, image);
    good_write("first", send(), 0);

    // Cut a write while the next packet is half accepted
    packet = send();
    wait_sent(packet);
    env.wait_clocks(ENCODE_WAIT);
    env.wr_source.gap_percent = 80;
    gate_on(1, rise);
    note($sformatf("write gate rose at clock %0d", rise));
    expect_write("cut by soft reset", rise, packet, 0);
    expect_status("cut by soft reset", 1, RESULT_ABORTED, 0, 1);
    partial = send();
    kept = send();
    while (packets[partial].first_clock < 0 || env.wr_source.index < 300) env.wait_clocks(1);
    @(negedge clk);
    apb_now(1, REG_CONTROL, PRECOMP_ON | CHAN_RESET_ON, data, error, done);
    if (error) fail("pslverr on CHAN_RESET");
    note($sformatf("soft reset written at clock %0d", done));

    // Hold tready low for the 16 clocks
    while (crz_tb_clock() < done + CHAN_RESET_CLOCKS) begin
      @(posedge clk);
      if (bus.s_axis_wr_tready) fail("tready high during the soft reset");
      if (bus.wr_enable && crz_tb_clock() > done + 1) fail("wr_enable high during the soft reset");
    end
    env.wr_source.gap_percent = 30;

    // Registers, bank and table are kept
    reg_expect(REG_CONTROL, 32'h13F, PRECOMP_ON, "CONTROL after soft reset");
    reg_expect(REG_ZONE_TABLE + APB_ADDR_W'(4 * ZONE_WORD_PRECOMP), '1, image[ZONE_WORD_PRECOMP],
               "precompensation word after soft reset");
    env.wait_clocks(WRITE_HOLD - (done - rise));
    gate_off(1);
    note("write gate held across the soft reset fell");
    if (packets[partial].last_clock < 0) fail("partial packet not taken through its TLAST");
    good_write("after soft reset", kept, 0);

    // Cut a read that is still owed a status, with a packet waiting
    gate_on(0, rise);
    note($sformatf("read gate rose at clock %0d", rise));
    expect_status("read cut by soft reset", 0, RESULT_ABORTED, 0, 1);
    env.wait_clocks(6);
    @(negedge clk);
    apb_now(1, REG_CONTROL, PRECOMP_ON | CHAN_RESET_ON, data, error, done);
    if (error) fail("pslverr on CHAN_RESET");
    note($sformatf("soft reset written at clock %0d", done));
    kept = send();
    while (crz_tb_clock() < done + 8) @(posedge clk);
    gate_off(0);

    // Gate rise and APB access in the first clock after the soft reset
    while (crz_tb_clock() < done + CHAN_RESET_CLOCKS) begin
      @(posedge clk);
      if (bus.s_axis_wr_tready) fail("tready high during the soft reset");
    end
    if (packets[kept].first_clock >= 0) fail("waiting packet accepted during the soft reset");
    @(negedge clk);
    bus.wr_gate = 1;
    rise = crz_tb_clock() + 1;
    note($sformatf("write gate rose at clock %0d, first clock after the soft reset", rise));
    expect_status("first clock after soft reset", 1, RESULT_UNDERRUN, 0, 1);
    apb_now(0, REG_CONTROL, '0, data, error, done);
    if (error || data[8:0] != PRECOMP_ON[8:0])
      fail($sformatf(
           "CONTROL read %08h pslverr %0d in the first clock after the soft reset", data, error));
    env.wait_clocks(200);
    gate_off(1);

    // The waiting packet went to the underrun gate, so the next one is written
    good_write("final", send(), 0);
    check_statuses();
  endtask

  // Two zones with their own precompensation, switched between sectors
  task automatic run_zone_switch();
    logic [31:0] first_image[ZONE_WORDS];
    logic [31:0] second_image[ZONE_WORDS];
    logic [31:0] changed[ZONE_WORDS];
    logic [31:0] data;
    byte unsigned tables[3][8];
    longint rise;
    longint done;
    bit error;
    int packet[6];

    note("writing zones 1 and 2 with their own precompensation");
    sector_check.enable = 1;
    random_table(first_image);
    tables[0] = sector_check.precomp_table;
    do random_table(second_image); while (sector_check.precomp_table == tables[0]);
    tables[1] = sector_check.precomp_table;
    do random_table(changed); while (sector_check.precomp_table == tables[0]);
    tables[2] = sector_check.precomp_table;
    reg_write(REG_CONTROL, PRECOMP_ON);
    write_table(2, second_image);
    load_zone(1, first_image);
    foreach (packet[i]) packet[i] = send();

    // Zone 1 sector, with zone 2 requested while it is written
    sector_check.precomp_table = tables[0];
    wait_sent(packet[0]);
    env.wait_clocks(ENCODE_WAIT);
    gate_on(1, rise);
    note($sformatf("zone 1 write gate rose at clock %0d", rise));
    expect_write("zone 1", rise, packet[0], 1);
    expect_status("zone 1", 1, RESULT_GOOD, 1, 1);
    env.wait_clocks(200);
    reg_write(REG_NEXT_ZONE, 2);
    wait_loaded();
    reg_expect(REG_ZONE_STATUS, 32'h1F1F_0F7F, 32'h0100_0231, "ZONE_STATUS with zone 2 pending");
    while (crz_tb_clock() < rise + WRITE_HOLD) @(posedge clk);
    gate_off(1);

    // Back-to-back zone 2 sector
    sector_check.precomp_table = tables[1];
    gate_on(1, rise);
    note($sformatf("zone 2 write gate rose at clock %0d", rise));
    expect_write("zone 2", rise, packet[1], 1);
    expect_status("zone 2", 1, RESULT_GOOD, 2, 1);
    repeat (WRITE_HOLD) @(negedge clk);
    gate_drop(1);

    // Gate during a load is ignored and its packet dropped
    env.wait_clocks(GATE_GAP_MIN);
    @(negedge clk);
    apb_now(1, REG_NEXT_ZONE, 1, data, error, done);
    if (error) fail("pslverr on NEXT_ZONE");
    gate_on(1, rise);
    note($sformatf(
         "write gate rose at clock %0d, %0d clocks after the load request", rise, rise - done));
    expect_status("during load", 1, RESULT_ZONE_NOT_READY, 0, 0);
    reg_expect(REG_ZONE_STATUS, 32'h40, 32'h40, "LOADING during the load");
    env.wait_clocks(100);
    gate_off(1);
    wait_loaded();

    // Zone 1 again, with its table changed while the sector is written
    sector_check.precomp_table = tables[0];
    wait_sent(packet[3]);
    env.wait_clocks(ENCODE_WAIT);
    gate_on(1, rise);
    note($sformatf("zone 1 write gate rose at clock %0d", rise));
    expect_write("zone 1 again", rise, packet[3], 1);
    expect_status("zone 1 again", 1, RESULT_GOOD, 1, 1);
    env.wait_clocks(500);
    reg_write(REG_ZONE_TABLE + APB_ADDR_W'('h100 + 4 * ZONE_WORD_PRECOMP),
              changed[ZONE_WORD_PRECOMP]);
    note("zone 1 precompensation rewritten while in use");
    while (crz_tb_clock() < rise + WRITE_HOLD) @(posedge clk);
    gate_off(1);

    // The bank keeps the old table until the zone is loaded again
    sector_check.precomp_table = tables[0];
    gate_on(1, rise);
    note($sformatf("zone 1 write gate rose at clock %0d without a reload", rise));
    expect_write("zone 1 not reloaded", rise, packet[4], 1);
    expect_status("zone 1 not reloaded", 1, RESULT_GOOD, 1, 1);
    repeat (WRITE_HOLD) @(negedge clk);
    gate_drop(1);
    reg_write(REG_NEXT_ZONE, 1);
    wait_loaded();
    sector_check.precomp_table = tables[2];
    good_write("zone 1 reloaded", packet[5], 1);
    check_statuses();
  endtask

  // Overlapping gates
  task automatic run_gates();
    logic [31:0] data;
    longint rise;
    longint write_rise;
    int packet;

    // Write gate under a read gate
    packet = send();
    wait_sent(packet);
    env.wait_clocks(ENCODE_WAIT);
    fork
      blank_read("read under which a write rose", 0);
      begin
        env.wait_clocks(100);
        pulse(1, 200, rise);
        note($sformatf("write gate rose at clock %0d under the read gate", rise));
        expect_status("write under read", 1, RESULT_GATE_OVERLAP, 0, 0);
      end
    join
    wait_statuses();
    reg_expect(REG_IRQ_STATUS, 32'hFFF & ~(32'(1) << IRQ_DEFECT),
               (32'(1) << IRQ_GATE_OVERLAP) | (32'(1) << IRQ_SYNC_MISSED), "IRQ_STATUS");
    if (bus.irq) fail("irq high with no cause enabled");
    reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_GATE_OVERLAP);
    env.wait_clocks(2);
    if (!bus.irq) fail("irq low with GATE_OVERLAP set and enabled");
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_GATE_OVERLAP);
    env.wait_clocks(2);
    if (bus.irq) fail("irq high after GATE_OVERLAP was cleared");
    reg_expect(REG_IRQ_STATUS, 32'(1) << IRQ_GATE_OVERLAP | 32'(1) << IRQ_SYNC_MISSED,
               32'(1) << IRQ_SYNC_MISSED, "IRQ_STATUS after clearing GATE_OVERLAP");

    // Read gate under a write, which is unaffected
    packet = send();
    wait_sent(packet);
    env.wait_clocks(ENCODE_WAIT);
    fork
      begin
        pulse(1, WRITE_HOLD, write_rise);
        note($sformatf("write gate rose at clock %0d", write_rise));
      end
      begin
        env.wait_clocks(500);
        pulse(0, 300, rise);
        note($sformatf("read gate rose at clock %0d under the write gate", rise));
        expect_status("read under write", 0, RESULT_GATE_OVERLAP, 0, 0);
      end
    join
    expect_write("write with a read rising", write_rise, packet, 1);
    expect_status("write with a read rising", 1, RESULT_GOOD, 0, 1);
    wait_statuses();
    if (!bus.irq) fail("irq low after a read gate overlap");
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_GATE_OVERLAP);

    // Both gates in one clock: the read is taken
    packet = send();
    wait_sent(packet);
    env.wait_clocks(ENCODE_WAIT);
    @(negedge clk);
    bus.rd_gate = 1;
    bus.wr_gate = 1;
    rise = crz_tb_clock() + 1;
    note($sformatf("both gates rose at clock %0d", rise));
    expect_status("read rising with a write", 0, RESULT_SYNC_MISSED, 0, 1);
    expect_status("write rising with a read", 1, RESULT_GATE_OVERLAP, 0, 0);
    repeat (200) @(negedge clk);
    gate_drop(1);
    repeat (SECTOR_CLOCKS) @(negedge clk);
    gate_drop(0);
    wait_statuses();
    if (!bus.irq) fail("irq low after a simultaneous rise");

    // The ignored write dropped its packet, so the next gate writes the next one
    good_write("after the simultaneous rise", send(), 0);
    check_statuses();
    reg_write(REG_IRQ_STATUS, 32'hFFF);
    env.wait_clocks(2);
    if (bus.irq) fail("irq high after every cause was cleared");
  endtask

  // Expected counters from a run of statuses
  function automatic void count_statuses(int first, int last, ref longint counts[STAT_COUNTERS],
                                         ref longint hist[HIST_BINS], ref logic [31:0] causes);
    foreach (counts[i]) counts[i] = 0;
    foreach (hist[i]) hist[i] = 0;
    causes = '0;
    for (int i = first; i < last; i++) begin
      crz_status_t st = env.status_sink.statuses[i].status;
      if (!st.write) begin
        counts[0]++;
        if (st.result == RESULT_GOOD) counts[1]++;
        if (st.result == RESULT_UNCORRECTABLE) counts[2]++;
        if (st.result == RESULT_SYNC_MISSED) counts[3]++;
        if (st.result == RESULT_OVERRUN) counts[4]++;
        counts[8] += st.erased_bits;
        counts[9] += st.local_iters;
        if (st.global_iters >= 2) counts[10]++;
        counts[11] += st.corrected_bits;
        if (st.result == RESULT_GOOD || st.result == RESULT_UNCORRECTABLE)
          hist[st.local_iters>15?15 : st.local_iters]++;
        if (st.result == RESULT_UNCORRECTABLE) causes[0] = 1;
        if (st.result == RESULT_SYNC_MISSED) causes[1] = 1;
        if (st.result == RESULT_OVERRUN) causes[2] = 1;
      end else begin
        counts[5]++;
        if (st.result == RESULT_UNDERRUN) begin
          counts[6]++;
          causes[3] = 1;
        end
      end
      if (st.result == RESULT_GATE_ERROR || st.result == RESULT_LENGTH_ERROR) causes[4] = 1;
      if (st.result == RESULT_GATE_OVERLAP) causes[5] = 1;
      if (st.result == RESULT_ABORTED) causes[6] = 1;
      if (st.result == RESULT_ZONE_NOT_READY) causes[7] = 1;
    end
  endfunction

  // Snapshot and compare every counter but the defect count
  task automatic snapshot_check(string name, int first, int last, logic [31:0] extra_causes);
    longint counts[STAT_COUNTERS];
    longint hist[HIST_BINS];
    logic [31:0] causes;
    logic [31:0] data;
    logic [31:0] mask;

    count_statuses(first, last, counts, hist, causes);
    reg_write(REG_STATS_CTRL, 1);
    note($sformatf("%s: snapshot of %0d statuses", name, last - first));
    for (int i = 0; i < STAT_COUNTERS; i++) begin
      reg_read(REG_STAT_BASE + APB_ADDR_W'(4 * i), data);
      if (i == STAT_DEFECTS) note($sformatf("%s: STAT_DEFECTS %0d", name, data));
      else if (longint'(data) != counts[i])
        fail($sformatf(
             "%s: STAT register %04h reads %0d, expected %0d",
             name,
             REG_STAT_BASE + 4 * i,
             data,
             counts[i]
             ));
    end
    for (int n = 0; n < HIST_BINS; n++) begin
      reg_read(REG_STAT_HIST + APB_ADDR_W'(4 * n), data);
      if (longint'(data) != hist[n])
        fail($sformatf("%s: STAT_ITER_HIST_%0d reads %0d, expected %0d", name, n, data, hist[n]));
    end
    note($sformatf(
         "%s: %0d read, %0d write, %0d sync missed, %0d underrun statuses counted",
         name,
         counts[0],
         counts[5],
         counts[3],
         counts[6]
         ));

    // Causes from the statuses, the snapshot and anything the caller adds
    causes |= extra_causes | (32'(1) << IRQ_SNAPSHOT_DONE);
    mask = 32'hFFF & ~(32'(1) << IRQ_DEFECT);
    reg_expect(REG_IRQ_STATUS, mask, causes, $sformatf("%s: IRQ_STATUS", name));
    reg_write(REG_IRQ_ENABLE, mask);
    env.wait_clocks(2);
    if (!bus.irq) fail($sformatf("%s: irq low with causes enabled", name));
    reg_write(REG_IRQ_STATUS, 32'hFFF);
    env.wait_clocks(2);
    reg_expect(REG_IRQ_STATUS, mask, '0, $sformatf("%s: IRQ_STATUS after clearing", name));
    if (bus.irq) fail($sformatf("%s: irq high after clearing", name));
    reg_write(REG_IRQ_ENABLE, 0);
  endtask

  // Counters and interrupts against the status port
  task automatic run_stats();
    longint rise;
    int first;
    int last;
    int packet;

    // Counters read 0 after reset
    for (int i = 0; i < STAT_COUNTERS; i++)
      reg_expect(REG_STAT_BASE + APB_ADDR_W'(4 * i), '1, '0, "STAT register after reset");
    load_zone(0, ZONE_DEFAULTS);

    // First period: good, underrun, sync miss, short read
    good_write("good 1", send(), 0);
    pulse(1, 100, rise);
    note($sformatf("write gate rose at clock %0d with no packet", rise));
    expect_status("underrun", 1, RESULT_UNDERRUN, 0, 1);
    packet = send();
    blank_read("blank read 1", 0);
    pulse(0, SHORT_READ, rise);
    note($sformatf("short read gate rose at clock %0d", rise));
    expect_status("short read", 0, RESULT_GATE_ERROR, 0, 1);
    wait_statuses();
    last = env.status_sink.statuses.size();
    snapshot_check("first period", 0, last, 32'(1) << IRQ_ZONE_LOADED);

    // Second period: good, two sync misses, overlap
    first = last;
    wait_sent(packet);
    good_write("good 2", send(), 0);
    blank_read("blank read 2", 0);
    fork
      blank_read("blank read 3", 0);
      begin
        env.wait_clocks(100);
        pulse(1, 200, rise);
        note($sformatf("write gate rose at clock %0d under the read gate", rise));
        expect_status("write under read", 1, RESULT_GATE_OVERLAP, 0, 0);
      end
    join
    packet = send();
    good_write("good 3", send(), 0);
    wait_statuses();
    last = env.status_sink.statuses.size();
    snapshot_check("second period", first, last, '0);
    check_statuses();
  endtask

  // Write STATS_CTRL and read one STAT register with its setup phase in the next clock
  task automatic snapshot_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                               output longint access);
    @(negedge clk);
    bus.psel = 1;
    bus.penable = 0;
    bus.pwrite = 1;
    bus.paddr = REG_STATS_CTRL;
    bus.pwdata = 32'd1;
    bus.pstrb = 4'hF;
    bus.pprot = '0;
    @(negedge clk);
    bus.penable = 1;
    @(posedge clk);
    access = crz_tb_clock();
    if (!bus.pready || bus.pslverr)
      fail($sformatf("STATS_CTRL write: pready %0d pslverr %0d in its first access clock",
                     bus.pready, bus.pslverr));

    @(negedge clk);
    bus.penable = 0;
    bus.pwrite = 0;
    bus.paddr = addr;
    bus.pwdata = '0;
    @(negedge clk);
    bus.penable = 1;
    @(posedge clk);
    if (!bus.pready || bus.pslverr)
      fail($sformatf("read of %04h: pready %0d pslverr %0d in its first access clock", addr,
                     bus.pready, bus.pslverr));
    data = bus.prdata;
    @(negedge clk);
    env.apb.idle();
  endtask

  // Read statuses, some dropped at the full descriptor queue, and write statuses, some dropped
  // at the full write status queue, while the status port is stalled
  task automatic lost_period(string name, ref longint counts[STAT_COUNTERS+2]);
    longint period[STAT_COUNTERS];
    longint hist[HIST_BINS];
    logic [31:0] causes;
    crz_tb_status got[$];
    longint rise;
    int first = env.status_sink.statuses.size();
    int last;
    int reads = 0;
    int writes = 0;
    int seen_reads = 0;
    int seen_writes = 0;
    int quiet_clocks = 0;

    // Stall the port and raise every gate
    env.status_sink.stall_percent = 100;
    pulse(0, SECTOR_CLOCKS + 8, rise);
    reads++;
    for (int i = 0; i < 24; i++) begin
      pulse(0, SHORT_READ, rise);
      reads++;
    end
    for (int i = 0; i < 8; i++) begin
      pulse(1, 100, rise);
      writes++;
    end
    env.wait_clocks(200);

    // Release the port and wait until no status has come for 2,000 clocks
    env.status_sink.stall_percent = 30;
    last = env.status_sink.statuses.size();
    while (quiet_clocks < 2000) begin
      env.wait_clocks(1);
      quiet_clocks++;
      if (env.status_sink.statuses.size() != last) begin
        last = env.status_sink.statuses.size();
        quiet_clocks = 0;
      end
    end

    // Count what reached the port and what was dropped
    for (int i = first; i < last; i++)
      if (env.status_sink.statuses[i].status.write) seen_writes++;
      else seen_reads++;
    count_statuses(first, last, period, hist, causes);
    foreach (period[i]) counts[i] = period[i];
    counts[STAT_COUNTERS] = writes - seen_writes;
    counts[STAT_COUNTERS+1] = reads - seen_reads;
    note($sformatf(
         "%s: %0d read gates, %0d read statuses, %0d sync missed; %0d write gates, %0d write statuses",
         name, reads, seen_reads, counts[3], writes, seen_writes));
    if (counts[STAT_COUNTERS] <= 0 || counts[STAT_COUNTERS+1] <= 0)
      fail($sformatf("%s: %0d write and %0d read statuses dropped, so the stall shows no loss",
                     name, counts[STAT_COUNTERS], counts[STAT_COUNTERS+1]));
  endtask

  // Compare every STAT register but the defect count with the expected counts
  task automatic stat_compare(string name, longint counts[STAT_COUNTERS+2]);
    logic [31:0] data;
    for (int i = 0; i < STAT_COUNTERS + 2; i++) begin
      if (i == STAT_DEFECTS) continue;
      reg_read(REG_STAT_BASE + APB_ADDR_W'(4 * i), data);
      if (longint'(data) != counts[i])
        fail($sformatf("%s: STAT register %04h reads %0d, expected %0d", name,
                       REG_STAT_BASE + 4 * i, data, counts[i]));
    end
  endtask

  // STAT reads set up in the clock after a snapshot, each first with a new count and then with
  // the count of an empty period, so that the previous copy differs in both
  task automatic run_stats_snapshot();
    string registers[6] = '{
        "STAT_READ_SECTORS",
        "STAT_SYNC_MISSES",
        "STAT_RD_STATUS_LOST",
        "STAT_WRITE_SECTORS",
        "STAT_WR_STATUS_LOST",
        "STAT_UNDERRUNS"
    };
    int index[6] = '{0, 3, STAT_COUNTERS + 1, 5, STAT_COUNTERS, 6};
    longint counts[STAT_COUNTERS+2];
    longint empty[STAT_COUNTERS+2];
    logic [31:0] data;
    longint access;

    load_zone(0, ZONE_DEFAULTS);
    foreach (empty[i]) empty[i] = 0;

    for (int pair = 0; pair < 3; pair++) begin
      int fresh = 2 * pair;
      int stale = 2 * pair + 1;
      string name = $sformatf("period %0d", pair + 1);

      lost_period(name, counts);

      // New count in the read right after the snapshot
      snapshot_read(REG_STAT_BASE + APB_ADDR_W'(4 * index[fresh]), data, access);
      note($sformatf("%s: snapshot access clock %0d, %s reads %0d in the next clock, expected %0d",
                     name, access, registers[fresh], data, counts[index[fresh]]));
      if (longint'(data) != counts[index[fresh]])
        fail($sformatf("%s: %s read right after the snapshot gives %0d, expected %0d", name,
                       registers[fresh], data, counts[index[fresh]]));
      stat_compare(name, counts);

      // Empty period, whose previous copy holds the count above
      snapshot_read(REG_STAT_BASE + APB_ADDR_W'(4 * index[stale]), data, access);
      note($sformatf("%s: empty snapshot at clock %0d, %s reads %0d in the next clock, previous copy %0d",
                     name, access, registers[stale], data, counts[index[stale]]));
      if (data != 0)
        fail($sformatf("%s: %s read right after an empty snapshot gives %0d, expected 0", name,
                       registers[stale], data));
      stat_compare($sformatf("%s, empty", name), empty);
    end
  endtask

  task run_bench(output int problems);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "none";
    void'($urandom(seed));
    failures = 0;
    read_seq = 0;
    write_seq = 0;
    rst_seen_low = 0;
    armed = 0;
    quiet = 0;
    idle_errors = 0;
    $display("ctl_%s: %0d lanes, seed %0d", scenario, LANES, seed);

    env = new(bus, LANES, seed);
    sector_check = new(LANES);
    env.start();
    env.reset(8);

    case (scenario)
      "reset": run_reset();
      "soft_reset": run_soft_reset();
      "zone_switch": run_zone_switch();
      "gates": run_gates();
      "stats": run_stats();
      "stats_snapshot": run_stats_snapshot();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    check_writes();
    problems = failures;
  endtask
endmodule
