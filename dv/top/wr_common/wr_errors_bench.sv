// Write error cases and gate-to-packet pairing

module wr_errors_bench #(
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
  localparam int unsigned ENCODE_WAIT = 2000;
  localparam int unsigned SHORT_GATE = 1000;

  // Clocks from the write path's gate start to wr_enable
  localparam longint SERIALIZER_LATENCY = 3;

  typedef struct {
    string name;
    longint rise;
    longint fall;
    crz_result_e result;
    int packet;
    bit full;
    bit partial;
  } gate_case_t;

  localparam longint CLOCK_LIMIT = 40 * SECTOR_CLOCKS + 200000;

  crz_tb_env env;
  crz_tb_wr_checker sector_check;
  crz_tb_packet packets[$];
  crz_tb_status statuses[$];
  gate_case_t cases[$];
  logic [31:0] zone_image[ZONE_WORDS];
  longint latency;
  int seed;
  int failures;
  bit error;

  // Queue a packet of random words and return its index
  function automatic int send(int unsigned words);
    crz_tb_packet packet = new();
    for (int w = 0; w < words; w++) packet.words.push_back($urandom());
    packets.push_back(packet);
    env.wr_source.send(packet);
    return packets.size() - 1;
  endfunction

  task automatic wait_sent(int index);
    while (packets[index].last_clock < 0) env.wait_clocks(1);
  endtask

  // Raise a write gate and record what it should do
  task automatic write_gate(string name, int unsigned clocks, crz_result_e result, int packet,
                            bit full, bit partial);
    gate_case_t item;
    longint rise;

    env.gates.pulse(1, clocks, rise);
    item.name = name;
    item.rise = rise;
    item.fall = rise + clocks;
    item.result = result;
    item.packet = packet;
    item.full = full;
    item.partial = partial;
    cases.push_back(item);
    $display("wr_errors: %s gate rose at clock %0d", name, rise);
  endtask

  task automatic normal_sector(string name, int packet);
    wait_sent(packet);
    env.wait_clocks(ENCODE_WAIT);
    write_gate(name, SECTOR_CLOCKS + GATE_EXTRA, RESULT_GOOD, packet, 1, 0);
  endtask

  // Written run that belongs to a gate, if any
  function automatic crz_tb_written find_written(gate_case_t item);
    foreach (env.wr_monitor.sectors[i])
    if (env.wr_monitor.sectors[i].gate_clock == item.rise) return env.wr_monitor.sectors[i];
    return null;
  endfunction

  // Written bits must be a prefix of the packet's sector
  function automatic int check_prefix(crz_tb_written sector, crz_tb_packet packet, string name);
    int unsigned words[SECTOR_WORDS];
    byte unsigned want_nrz[SECTOR_BITS];
    byte unsigned want_precomp[SECTOR_BITS];
    int problems = 0;

    foreach (words[i]) words[i] = packet.words[i];
    crz_model_write_sector(words, sector_check.precomp_table, sector_check.enable, want_nrz,
                           want_precomp);
    for (int j = 0; j < sector.nrz.size() && j < SECTOR_BITS; j++) begin
      if (sector.nrz[j] != want_nrz[j] || sector.precomp[j] != want_precomp[j]) begin
        if (problems == 0)
          $display(
              "%s: bit %0d (clock %0d lane %0d): nrz %0d precomp %0d, expected %0d %0d",
              name,
              j,
              sector.first_clock + j / LANES,
              j % LANES,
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

  task run_bench(output int problems);
    int p;
    int cut;
    longint rise;
    bit [31:0] control;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("wr_errors: %0d lanes, seed %0d", LANES, seed);
    failures = 0;

    env = new(bus, LANES, seed);
    sector_check = new(LANES);
    env.start();
    env.reset(8);

    // Program a random precompensation table into zone 0
    zone_image = ZONE_DEFAULTS;
    for (int i = 0; i < 8; i++) begin
      sector_check.precomp_table[i] = 8'($urandom_range(7));
      zone_image[ZONE_WORD_PRECOMP][3*i+:3] = sector_check.precomp_table[i][2:0];
    end
    sector_check.enable = 1;
    control = 32'(1) << CONTROL_PRECOMP_ENABLE;
    env.apb.write(REG_CONTROL, control, error);
    if (error) failures++;
    env.load_zone(0, zone_image, error);
    if (error) failures++;

    // Underrun: the gate comes first, and the packet sent after it is discarded
    $display("wr_errors: underrun");
    write_gate("underrun", SECTOR_CLOCKS + GATE_EXTRA, RESULT_UNDERRUN, -1, 0, 0);
    p = send(SECTOR_WORDS);
    cases[$].packet = p;
    normal_sector("after underrun", send(SECTOR_WORDS));

    // Short and long packets
    $display("wr_errors: wrong-length packets");
    p = send(SECTOR_WORDS - 24);
    wait_sent(p);
    env.wait_clocks(ENCODE_WAIT);
    write_gate("short packet", SECTOR_CLOCKS + GATE_EXTRA, RESULT_LENGTH_ERROR, p, 0, 0);
    normal_sector("after short packet", send(SECTOR_WORDS));
    p = send(SECTOR_WORDS + 6);
    wait_sent(p);
    env.wait_clocks(ENCODE_WAIT);
    write_gate("long packet", SECTOR_CLOCKS + GATE_EXTRA, RESULT_LENGTH_ERROR, p, 0, 0);
    normal_sector("after long packet", send(SECTOR_WORDS));

    // Write gate rising under a read gate is ignored and its packet dropped
    $display("wr_errors: overlap with the read gate");
    p = send(SECTOR_WORDS);
    wait_sent(p);
    env.wait_clocks(ENCODE_WAIT);
    fork
      env.gates.pulse(0, 600, rise);
      begin
        env.wait_clocks(100);
        write_gate("overlap", 200, RESULT_GATE_OVERLAP, p, 0, 0);
      end
    join
    normal_sector("after overlap", send(SECTOR_WORDS));

    // Gate falling early stops the write
    $display("wr_errors: gate falling early");
    p = send(SECTOR_WORDS);
    wait_sent(p);
    env.wait_clocks(ENCODE_WAIT);
    write_gate("early fall", SHORT_GATE, RESULT_GATE_ERROR, p, 0, 1);
    normal_sector("after early fall", send(SECTOR_WORDS));

    // Soft reset while a packet is half accepted
    $display("wr_errors: soft reset mid-packet");
    env.wait_clocks(6000);
    env.wr_source.gap_percent = 80;
    p = send(SECTOR_WORDS);
    while (env.wr_source.queue.size() != 0 && env.wr_source.index < 300) env.wait_clocks(1);
    env.apb.write(REG_CONTROL, control | (32'(1) << CONTROL_CHAN_RESET), error);
    if (error) failures++;
    env.wr_source.gap_percent = 30;
    normal_sector("after soft reset", send(SECTOR_WORDS));

    // Soft reset while a sector is written: aborted, and the gate stays ignored
    $display("wr_errors: soft reset mid-sector");
    p = send(SECTOR_WORDS);
    wait_sent(p);
    env.wait_clocks(ENCODE_WAIT);
    fork
      write_gate("reset mid-sector", SECTOR_CLOCKS + GATE_EXTRA, RESULT_ABORTED, p, 0, 1);
      begin
        env.wait_clocks(2000);
        env.apb.write(REG_CONTROL, control | (32'(1) << CONTROL_CHAN_RESET), error);
        if (error) failures++;
      end
    join
    normal_sector("final", send(SECTOR_WORDS));

    // Collect statuses
    for (int t = 0; t < 20000; t++) begin
      env.status_sink.select(1, statuses);
      if (statuses.size() >= cases.size()) break;
      env.wait_clocks(1);
    end
    env.wait_clocks(200);
    env.status_sink.select(1, statuses);

    // Take the gate-to-write latency from the first written sector
    latency = -1;
    foreach (cases[i]) begin
      automatic crz_tb_written sector = find_written(cases[i]);
      if (cases[i].full && sector != null) begin
        latency = sector.first_clock - cases[i].rise;
        break;
      end
    end
    $display("wr_errors: wr_gate to wr_enable latency %0d clocks", latency);

    // Check each gate's status, in order
    if (statuses.size() != cases.size()) begin
      $display("wr_errors: %0d write statuses, expected %0d", statuses.size(), cases.size());
      failures++;
    end
    foreach (cases[i]) begin
      automatic crz_tb_written sector = find_written(cases[i]);
      automatic int problems = 0;

      if (i < statuses.size()) begin
        automatic crz_status_t st = statuses[i].status;
        if (st.result != cases[i].result || st.seq != SEQ_W'(i) || !st.write ||
            st.zone != '0 || st.retained || st.global_iters != '0 || st.local_iters != '0 ||
            st.erased_bits != '0 || st.corrected_bits != '0) begin
          $display("%s: status seq %0d result %0d at clock %0d, expected seq %0d result %0d",
                   cases[i].name, st.seq, st.result, statuses[i].clock, i, cases[i].result);
          problems++;
        end
      end

      // Check what the gate wrote
      if (cases[i].full) begin
        if (sector == null) begin
          $display("%s: nothing written", cases[i].name);
          problems++;
        end else begin
          problems += sector_check.check(sector, packets[cases[i].packet], cases[i].name);
          if (sector.first_clock - cases[i].rise != latency) begin
            $display("%s: latency %0d clocks", cases[i].name, sector.first_clock - cases[i].rise);
            problems++;
          end
        end
      end else if (cases[i].partial) begin
        if (sector == null) begin
          $display("%s: nothing written", cases[i].name);
          problems++;
        end else begin
          problems += check_prefix(sector, packets[cases[i].packet], cases[i].name);
          if (cases[i].result == RESULT_GATE_ERROR &&
              sector.last_clock != cases[i].fall + latency - SERIALIZER_LATENCY) begin
            $display("%s: gate seen low at clock %0d, last written clock %0d, expected %0d",
                     cases[i].name, cases[i].fall, sector.last_clock,
                     cases[i].fall + latency - SERIALIZER_LATENCY);
            problems++;
          end
        end
      end else if (sector != null) begin
        $display("%s: wrote %0d bits from clock %0d", cases[i].name, sector.nrz.size(),
                 sector.first_clock);
        problems++;
      end
      $display("wr_errors: %s: %0d problems", cases[i].name, problems);
      failures += problems;
    end

    problems = failures;
  endtask
endmodule
