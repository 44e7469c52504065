// Zone table, bank loads and bank hand-over

module crz_control_zones_tb #(
    parameter string BENCH = ""
);
  import crz_pkg::*;
  import crz_regs_tb_pkg::*;
  import crz_control_tb_pkg::*;

  localparam int unsigned LOAD_CLOCKS = 33;

  logic clk = 0;
  logic rst_n;
  crz_loop_state_t loop_state;
  crz_event_t events;
  logic irq;

  // Run alone, or when +bench names this bench in a shared binary
  function automatic bit selected();
    string name;
    return BENCH == "" || ($value$plusargs("bench=%s", name) && name == BENCH);
  endfunction

  initial if (selected()) forever #1 clk = ~clk;

  crz_apb_if apb (.clk(clk));
  crz_cfg_if cfg (.clk(clk));
  crz_zone_ctl_if zone (.clk(clk));
  crz_retain_if retain (.clk(clk));
  crz_status_if status (.clk(clk));

  crz_control u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb       (apb),
      .cfg       (cfg),
      .zone      (zone),
      .retain    (retain),
      .loop_state(loop_state),
      .events    (events),
      .status        (status),
      .wr_status_lost(1'b0),
      .rd_status_lost(1'b0),
      .irq           (irq)
  );

  crz_apb_driver bus;
  int errors = 0;
  bit checking = 0;
  bit traffic_done = 0;
  longint cycle = 0;

  // Reference state
  zone_words_t table_model[NUM_ZONES];
  crz_zone_t bank_model[2];
  logic active_bank;
  logic [3:0] active_zone;
  logic pending_valid;
  logic [3:0] pending_zone;
  bit loading;
  bit load_reading;
  logic [3:0] load_zone;
  longint load_base;
  int load_stalls;
  int users[2];

  // Coverage of the rules
  int loads_done = 0;
  int loads_waited = 0;
  int restarts = 0;
  int double_requests = 0;
  int takes = 0;
  int double_releases = 0;
  logic [31:0] status_expected;
  int status_reads = 0;
  int take_range = 7;
  int release_range = 11;
  int take_with_release = 0;
  int soft_reset_clears = 0;
  int active_writes = 0;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  function automatic crz_zone_t table_zone(logic [3:0] index);
    return unpack_zone(table_model[index]);
  endfunction

  // Compare and then advance the reference every clock
  always @(posedge clk) begin
    logic apb_complete;
    logic apb_table_write;
    logic apb_table_read;
    logic apb_next_zone;
    logic [3:0] written_zone;
    logic take_bank;
    int delta[2];
    longint earliest;
    int users_before[2];

    cycle++;
    if (!rst_n) begin
      bank_model[0] = default_zone();
      bank_model[1] = default_zone();
      active_bank = 0;
      active_zone = 0;
      pending_valid = 0;
      pending_zone = 0;
      loading = 0;
      load_reading = 0;
      users = '{0, 0};
    end else if (checking) begin
      // The load ends no sooner than the rule allows and no later than its stalls
      if (loading && !zone.pending_loading) begin
        earliest = load_base + LOAD_CLOCKS;
        if (!load_reading || cycle < earliest || cycle > earliest + load_stalls)
          fail($sformatf(
               "load of zone %0d ended at %0d, window %0d..%0d, reading %0d",
               load_zone,
               cycle,
               earliest,
               earliest + load_stalls,
               load_reading
               ));
        loading = 0;
        load_reading = 0;
        pending_valid = 1;
        pending_zone = load_zone;
        bank_model[~active_bank] = table_zone(load_zone);
        if (cfg.bank[~active_bank] !== bank_model[~active_bank])
          fail($sformatf("loaded bank %0d does not hold zone %0d", !active_bank, load_zone));
        loads_done++;
      end else if (zone.pending_loading !== 1'(loading)) begin
        fail($sformatf("pending_loading %0d, expected %0d", zone.pending_loading, loading));
      end

      // Compare the hand-over state
      if (zone.active_bank !== active_bank || zone.active_zone !== active_zone)
        fail($sformatf(
             "active bank %0d zone %0d, expected %0d %0d",
             zone.active_bank,
             zone.active_zone,
             active_bank,
             active_zone
             ));
      if (zone.pending_valid !== pending_valid
          || (pending_valid && zone.pending_zone !== pending_zone))
        fail($sformatf(
             "pending %0d zone %0d, expected %0d %0d",
             zone.pending_valid,
             zone.pending_zone,
             pending_valid,
             pending_zone
             ));
      if (int'(u_dut.bank_users[0]) != users[0] || int'(u_dut.bank_users[1]) != users[1])
        fail($sformatf(
             "users %0d %0d, expected %0d %0d",
             u_dut.bank_users[0],
             u_dut.bank_users[1],
             users[0],
             users[1]
             ));

      // A bank that is active, pending or in use must match the reference
      for (int b = 0; b < 2; b++) begin
        if ((b == active_bank || users[b] != 0 || pending_valid) && cfg.bank[b] !== bank_model[b])
          fail($sformatf("bank %0d differs from the reference", b));
      end

      // A ZONE_STATUS read returns the state of its setup clock
      if (apb.psel && !apb.penable && !apb.pwrite && apb.paddr == ZONE_STATUS) begin
        status_expected = '0;
        status_expected[3:0] = active_zone;
        status_expected[4] = active_bank;
        status_expected[5] = pending_valid;
        status_expected[6] = loading;
        status_expected[11:8] = pending_zone;
        status_expected[20:16] = 5'(users[0]);
        status_expected[28:24] = 5'(users[1]);
      end

      // Sample this clock's requests
      apb_complete = apb.psel && apb.penable && apb.pready && !apb.pslverr;
      apb_table_write = apb_complete && apb.pwrite && apb.paddr[15:12] == 4'h1;
      apb_table_read = apb.psel && !apb.penable && !apb.pwrite && apb.paddr[15:12] == 4'h1;
      apb_next_zone = apb_complete && apb.pwrite && apb.paddr == NEXT_ZONE;
      written_zone = apb.paddr[11:8];

      // Count sectors per bank
      users_before = users;
      take_bank = pending_valid ? ~active_bank : active_bank;
      delta = '{0, 0};
      if (zone.take) begin
        if (loading) fail("take while loading");
        delta[take_bank]++;
        takes++;
        if (zone.release_fmt || zone.release_wr) take_with_release++;
      end
      if (zone.release_fmt && zone.release_wr && zone.release_fmt_bank == zone.release_wr_bank)
        double_releases++;
      if (zone.release_fmt) delta[zone.release_fmt_bank]--;
      if (zone.release_wr) delta[zone.release_wr_bank]--;
      if (cfg.chan_rst) begin
        if (users[0] + users[1] + delta[0] + delta[1] > 0) soft_reset_clears++;
        users = '{0, 0};
      end else begin
        users[0] += delta[0];
        users[1] += delta[1];
      end

      if (zone.take && pending_valid) begin
        active_bank   = ~active_bank;
        active_zone   = pending_zone;
        pending_valid = 0;
      end

      // Track the table and the load
      if (apb_table_write) begin
        table_model[written_zone][apb.paddr[7:2]] = apb.pwdata;
        if (written_zone == active_zone) active_writes++;
      end
      if (apb_next_zone) begin
        if (loading) double_requests++;
        loading = 1;
        load_reading = 0;
        load_zone = apb.pwdata[3:0];
        pending_valid = 0;
        pending_zone = load_zone;
      end else if (loading && load_reading && apb_table_write && written_zone == load_zone) begin
        load_base   = cycle;
        load_stalls = 0;
        restarts++;
      end else if (loading && !load_reading && users_before[~active_bank] == 0) begin
        if (cycle > load_base) loads_waited++;
        load_reading = 1;
        load_base = cycle;
        load_stalls = 0;
      end else if (loading && load_reading && (apb_table_write || apb_table_read)) begin
        load_stalls++;
      end
      if (apb_next_zone) load_base = cycle + 1;
    end
  end

  // Drive gate starts and releases like the gate, format and write units
  initial begin
    zone.take = 0;
    zone.release_fmt = 0;
    zone.release_fmt_bank = 0;
    zone.release_wr = 0;
    zone.release_wr_bank = 0;
    wait (checking);
    while (!traffic_done) begin
      int b;
      int taken;
      @(negedge clk);

      // Alternate between filling the banks and draining them
      if (cycle % 256 == 0) begin
        take_range = $urandom_range(12, 2);
        release_range = $urandom_range(12, 1);
      end
      zone.take = !zone.pending_loading && !cfg.chan_rst && $urandom_range(take_range) == 0 &&
          users[0] + users[1] < 12;
      zone.release_fmt = 0;
      zone.release_wr = 0;
      if ($urandom_range(release_range) == 0) begin
        b = $urandom_range(1);
        if (users[b] > 0) begin
          zone.release_fmt = 1;
          zone.release_fmt_bank = 1'(b);
        end
      end
      if ($urandom_range(release_range) == 0) begin
        b = $urandom_range(1);
        taken = (zone.release_fmt && zone.release_fmt_bank == 1'(b)) ? 1 : 0;
        if (users[b] > taken) begin
          zone.release_wr = 1;
          zone.release_wr_bank = 1'(b);
        end
      end
    end
    @(negedge clk);
    zone.take = 0;
    zone.release_fmt = 0;
    zone.release_wr = 0;
  end

  // Write random parameters into one zone
  task automatic write_zone(logic [3:0] index, int unsigned words);
    bit error;
    crz_zone_t params;
    zone_words_t packed_words;
    for (int i = 0; i < $bits(crz_zone_t); i += 32) params[i+:32] = $urandom;
    packed_words = pack_zone(params);
    for (int w = 0; w < int'(words); w++) begin
      bus.write(ZONE_TABLE + ZONE_STRIDE * 16'(index) + 16'(4 * w), packed_words[w], error,
                1'($urandom_range(1)));
      if (error) fail("zone table write gave PSLVERR");
    end
    bus.idle();
  endtask

  initial begin
    int seed;
    bit error;
    logic [31:0] data;

    if (!selected()) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("control_zones: seed %0d", seed);

    retain.retained = 0;
    retain.retained_seq = '0;
    retain.busy = 0;
    retain.refused = 0;
    status.valid = 0;
    status.ready = 1;
    status.status = '0;
    loop_state = '0;
    events = '0;
    bus = new(apb);
    bus.init();

    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    if (cfg.bank[0] !== default_zone() || cfg.bank[1] !== default_zone())
      fail("banks do not hold the default parameters after reset");

    // Give every zone defined contents first
    for (int z = 0; z < int'(NUM_ZONES); z++) write_zone(4'(z), ZONE_WORDS_USED);
    for (int z = 0; z < int'(NUM_ZONES); z++) begin
      for (int w = 0; w < int'(ZONE_WORDS); w++) begin
        bus.read(ZONE_TABLE + ZONE_STRIDE * 16'(z) + 16'(4 * w), data, error, 1);
        table_model[z][w] = data;
      end
    end
    bus.idle();
    $display("control_zones: zone table filled");
    checking = 1;

    // Run random table writes, loads, soft resets and status reads
    for (int n = 0; n < 600; n++) begin
      case ($urandom_range(
          9
      ))
        0, 1: write_zone(4'($urandom_range(15)), $urandom_range(ZONE_WORDS_USED, 1));
        2, 3, 4: begin
          bus.write(NEXT_ZONE, $urandom_range(15), error, 1'($urandom_range(1)));
          if ($urandom_range(3) == 0) bus.write(NEXT_ZONE, $urandom_range(15), error);
        end
        5: begin
          if (zone.pending_loading) write_zone(u_dut.u_zones.load_zone, 3);
        end
        6: if ($urandom_range(5) == 0) bus.write(CONTROL, 32'h100, error);
        default: begin
          bus.read(ZONE_STATUS, data, error);
          status_reads++;
          if (error || data !== status_expected)
            fail($sformatf("ZONE_STATUS %h, expected %h", data, status_expected));
          bus.idle($urandom_range(40));
        end
      endcase
      if (n % 100 == 99)
        $display(
            "control_zones: %0d steps, %0d loads, %0d takes, %0d errors",
            n + 1,
            loads_done,
            takes,
            errors
        );
    end

    // Let the last load finish
    traffic_done = 1;
    repeat (200) @(negedge clk);
    bus.read(IRQ_STATUS, data, error);
    if (!data[IRQ_STATUS_ZONE_LOADED_LSB]) fail("ZONE_LOADED interrupt cause not set");

    $display("control_zones: %0d loads (%0d waited for a bank), %0d restarts", loads_done,
             loads_waited, restarts);
    $display("control_zones: %0d repeated requests, %0d takes (%0d with a release)",
             double_requests, takes, take_with_release);
    $display("control_zones: %0d soft-reset clears, %0d writes to the active zone",
             soft_reset_clears, active_writes);
    $display("control_zones: %0d double releases of one bank", double_releases);
    if (loads_done < 10 || loads_waited == 0 || restarts == 0 || double_requests == 0
        || take_with_release == 0 || soft_reset_clears == 0 || active_writes == 0
        || double_releases == 0)
      fail("a bank rule was not exercised");
    $display("control_zones: %0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
