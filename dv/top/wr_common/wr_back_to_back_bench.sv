// Back-to-back write sectors

module wr_back_to_back_bench #(
    parameter int unsigned LANES   = 8,
    parameter int unsigned SECTORS = 4
) (
    input logic clk,
    crz_tb_if bus
);
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;
  import crz_tb_pkg::*;

  localparam int unsigned SECTOR_CLOCKS = (SECTOR_BITS + LANES - 1) / LANES;

  // Extra gate clocks beyond the sector, covering the gate-to-write latency
  localparam int unsigned GATE_EXTRA = 32;

  // Clocks allowed from a packet's last word until its sector is encoded
  localparam int unsigned ENCODE_WAIT = 2000;

  localparam longint CLOCK_LIMIT = 2 * (SECTORS + 2) * SECTOR_CLOCKS + 100000;

  crz_tb_env env;
  crz_tb_wr_checker sector_check;
  crz_tb_packet packets[SECTORS];
  crz_tb_status statuses[$];
  logic [31:0] zone_image[ZONE_WORDS];
  longint rises[SECTORS];
  longint latency;
  int seed;
  int failures;
  bit error;

  task run_bench(output int problems);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("wr_back_to_back: %0d lanes, %0d sectors, seed %0d", LANES, SECTORS, seed);
    failures = 0;

    env = new(bus, LANES, seed);
    sector_check = new(LANES);
    env.start();
    env.reset(8);

    // Program a random precompensation table into zone 0
    $display("wr_back_to_back: loading zone 0 with random precompensation");
    zone_image = ZONE_DEFAULTS;
    for (int i = 0; i < 8; i++) begin
      sector_check.precomp_table[i] = 8'($urandom_range(7));
      zone_image[ZONE_WORD_PRECOMP][3*i+:3] = sector_check.precomp_table[i][2:0];
    end
    sector_check.enable = 1;
    env.apb.write(REG_CONTROL, 32'(1) << CONTROL_PRECOMP_ENABLE, error);
    if (error) failures++;
    env.load_zone(0, zone_image, error);
    if (error) failures++;

    // Queue every packet of random data
    foreach (packets[s]) begin
      packets[s] = new();
      for (int w = 0; w < SECTOR_WORDS; w++) packets[s].words.push_back($urandom());
      env.wr_source.send(packets[s]);
    end

    // Raise the first gate once its sector is encoded
    while (packets[0].last_clock < 0) env.wait_clocks(1);
    env.wait_clocks(ENCODE_WAIT);

    // Write the sectors at the minimum gate gap
    for (int s = 0; s < SECTORS; s++) begin
      env.gates.pulse(1, SECTOR_CLOCKS + GATE_EXTRA, rises[s]);
      $display("wr_back_to_back: gate %0d rose at clock %0d", s, rises[s]);
    end

    // Collect the statuses
    for (int t = 0; t < 4000; t++) begin
      env.status_sink.select(1, statuses);
      if (statuses.size() >= SECTORS) break;
      env.wait_clocks(1);
    end
    env.wait_clocks(100);
    env.status_sink.select(1, statuses);

    // Check every written sector against the model
    if (env.wr_monitor.sectors.size() != SECTORS) begin
      $display("wr_back_to_back: %0d sectors written, expected %0d", env.wr_monitor.sectors.size(),
               SECTORS);
      failures++;
    end
    foreach (env.wr_monitor.sectors[s]) begin
      automatic crz_tb_written sector = env.wr_monitor.sectors[s];
      automatic string name = $sformatf("sector %0d", s);
      automatic int problems;

      if (s >= SECTORS) break;
      problems = sector_check.check(sector, packets[s], name);
      if (s == 0) latency = sector.first_clock - rises[0];
      if (sector.first_clock - rises[s] != latency) begin
        $display("%s: gate-to-write latency %0d, sector 0 had %0d", name,
                 sector.first_clock - rises[s], latency);
        problems++;
      end
      $display("wr_back_to_back: %s written at clock %0d, latency %0d: %0d problems", name,
               sector.first_clock, sector.first_clock - rises[s], problems);
      failures += problems;
    end

    // Check the write statuses in gate order
    if (statuses.size() != SECTORS) begin
      $display("wr_back_to_back: %0d write statuses, expected %0d", statuses.size(), SECTORS);
      failures++;
    end
    foreach (statuses[i]) begin
      automatic crz_status_t st = statuses[i].status;
      if (i >= SECTORS) break;
      if (st.result != RESULT_GOOD || st.seq != SEQ_W'(i) || st.zone != '0 || !st.write ||
          st.retained || st.global_iters != '0 || st.local_iters != '0 ||
          st.erased_bits != '0 || st.corrected_bits != '0) begin
        $display("wr_back_to_back: status %0d at clock %0d: seq %0d zone %0d result %0d", i,
                 statuses[i].clock, st.seq, st.zone, st.result);
        failures++;
      end
    end

    if (env.wr_monitor.pad_errors != 0) begin
      $display("wr_back_to_back: %0d clocks with bits or codes while wr_enable was low",
               env.wr_monitor.pad_errors);
      failures++;
    end

    problems = failures;
  endtask
endmodule
