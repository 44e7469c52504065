// Channel environment plumbing without a DUT

module chan_env_tb;
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;
  import crz_tb_pkg::*;

  parameter int unsigned LANES = 8;

  localparam int unsigned SECTOR_CLOCKS = (SECTOR_BITS + LANES - 1) / LANES;
  localparam longint WRITE_CLOCK = 20;
  localparam longint READ_CLOCK = WRITE_CLOCK + SECTOR_CLOCKS + 50;
  localparam int unsigned READ_CLOCKS = 400;
  localparam longint PHASE_CLOCK = READ_CLOCK + 200;

  logic clk;
  crz_tb_if bus (.clk(clk));

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  crz_tb_env env;
  int unsigned words[SECTOR_WORDS];
  byte unsigned precomp_table[8];
  byte unsigned nrz[SECTOR_BITS];
  byte unsigned precomp[SECTOR_BITS];
  int seed;
  int failures;
  int checked;

  // Stand in for the DUT outputs that the environment watches
  initial begin
    bus.wr_enable = 0;
    bus.wr_nrz = '0;
    bus.wr_precomp = '0;
    bus.afe_gain_code = GAIN_CODE_NOMINAL;
    bus.afe_phase_code = '0;
    bus.s_axis_wr_tready = 0;
    bus.m_axis_rd_tvalid = 0;
    bus.m_axis_rd_tdata = '0;
    bus.m_axis_rd_tlast = 0;
    bus.m_axis_st_tvalid = 0;
    bus.m_axis_st_tdata = '0;
    bus.pready = 1;
    bus.prdata = '0;
    bus.pslverr = 0;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("chan_env: %0d lanes, seed %0d", LANES, seed);
    failures = 0;
    checked = 0;

    env = new(bus, LANES, seed);
    env.start();
    env.reset(4);

    // Build one sector with the write model
    foreach (words[i]) words[i] = $urandom();
    foreach (precomp_table[i]) precomp_table[i] = 8'($urandom_range(7));
    crz_model_write_sector(words, precomp_table, 1, nrz, precomp);

    // Play it on the write port from WRITE_CLOCK
    $display("chan_env: writing a sector from clock %0d", WRITE_CLOCK);
    while (env.clock() + 1 < WRITE_CLOCK) env.wait_clocks(1);
    for (int n = 0; n < SECTOR_CLOCKS; n++) begin
      @(negedge clk);
      bus.wr_enable = 1;
      for (int i = 0; i < LANES; i++) begin
        automatic int j = n * LANES + i;
        bus.wr_nrz[i] = j < SECTOR_BITS ? nrz[j][0] : 1'b0;
        bus.wr_precomp[i] = j < SECTOR_BITS ? precomp[j][2:0] : '0;
      end
    end
    @(negedge clk);
    bus.wr_enable = 0;
    bus.wr_nrz = '0;
    bus.wr_precomp = '0;

    // Check the monitor and the stored track
    env.wait_clocks(2);
    if (env.wr_monitor.sectors.size() != 1) begin
      $display("chan_env: monitor holds %0d sectors", env.wr_monitor.sectors.size());
      failures++;
    end else if (env.wr_monitor.sectors[0].first_clock != WRITE_CLOCK ||
                 env.wr_monitor.sectors[0].nrz.size() != SECTOR_CLOCKS * LANES) begin
      $display("chan_env: monitor saw %0d bits from clock %0d",
               env.wr_monitor.sectors[0].nrz.size(), env.wr_monitor.sectors[0].first_clock);
      failures++;
    end
    for (int j = 0; j < SECTOR_BITS; j++)
    if (crz_chan_bit(env.afe.handle, int'(WRITE_CLOCK * LANES) + j) != int'(nrz[j])) failures++;
    $display("chan_env: monitor and track after the write: %0d problems", failures);

    // Read it back aligned to the first written bit
    env.afe.align(READ_CLOCK, real'(WRITE_CLOCK * LANES));
    while (env.clock() < PHASE_CLOCK - 1) @(posedge clk);
    bus.afe_phase_code = 7'd64;
    @(posedge clk);
    bus.afe_phase_code = 7'd72;
    while (env.clock() < READ_CLOCK + READ_CLOCKS) env.wait_clocks(1);
    $display("chan_env: %0d samples compared after the phase steps", checked);
    if (checked != READ_CLOCKS * LANES) failures++;

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d problems", failures);
    $finish;
  end

  // Compare every sample of the read window with the readback at its expected instant
  always @(posedge clk) begin
    longint cycle;
    longint n;
    real shift;
    real at;
    int want;
    int got;

    cycle = crz_tb_clock() - 1;
    if (env != null && cycle + 1 >= READ_CLOCK && cycle + 1 < READ_CLOCK + READ_CLOCKS) begin
      n = cycle + 1 - READ_CLOCK;
      shift = 0.0;
      if (cycle + 1 >= PHASE_CLOCK + 2) shift = -0.5;
      if (cycle + 1 >= PHASE_CLOCK + 3) shift = -0.5 + 8.0 / 128.0;
      for (int i = 0; i < LANES; i++) begin
        at   = real'(WRITE_CLOCK * LANES + n * LANES + i) + 0.5 + shift;
        want = crz_chan_quantize(16.0 * crz_chan_analog(env.afe.handle, at));
        got  = int'($signed(bus.adc_data[i]));
        checked++;
        if (got != want) begin
          if (failures < 5)
            $display(
                "chan_env: clock %0d lane %0d: sample %0d, expected %0d", cycle + 1, i, got, want
            );
          failures++;
        end
      end
    end
  end
endmodule
