// Statistics counters, snapshots and interrupt causes

module crz_control_stats_tb #(
    parameter string BENCH = ""
);
  import crz_pkg::*;
  import crz_regs_tb_pkg::*;
  import crz_control_tb_pkg::*;

  localparam int unsigned COUNTERS = 30;
  localparam int unsigned SCALARS = 14;
  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;

  logic clk = 0;
  logic rst_n;
  crz_loop_state_t loop_state;
  crz_event_t events;
  logic wr_status_lost;
  logic rd_status_lost;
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
      .wr_status_lost(wr_status_lost),
      .rd_status_lost(rd_status_lost),
      .irq           (irq)
  );

  crz_apb_driver bus;
  crz_tb_stream stimulus;
  crz_tb_stream draws;
  int errors = 0;
  bit running = 0;
  int valid_percent = 50;
  bit saturate = 0;

  // Reference counters in register order, histogram after the fourteen scalars
  longint unsigned count[COUNTERS];
  longint unsigned shadow[COUNTERS];
  logic [13:0] irq_status_model;
  logic [13:0] irq_pending;
  logic [13:0] irq_enable_model;
  int snapshots_with_traffic = 0;
  int snapshots = 0;
  int transfers = 0;
  int clear_collisions = 0;
  int rd_lost_pulses = 0;
  logic [13:0] irq_read_expected;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("ERROR: %t: %s", $time, message);
  endfunction

  function automatic logic [15:0] stat_offset(int index);
    return index < int'(SCALARS) ? STAT_READ_SECTORS + 16'(4 * index)
        : STAT_ITER_HIST_0 + 16'(4 * (index - int'(SCALARS)));
  endfunction

  // Reference increments of one clock
  function automatic void increments(input bit fire, input crz_status_t word,
                                     input crz_event_t flags, input bit lost, input bit rd_lost,
                                     output longint unsigned add[COUNTERS]);
    bit read = fire && !word.write;
    foreach (add[i]) add[i] = 0;
    add[0]  = read;
    add[1]  = read && word.result == RESULT_GOOD;
    add[2]  = read && word.result == RESULT_UNCORRECTABLE;
    add[3]  = read && word.result == RESULT_SYNC_MISSED;
    add[4]  = read && word.result == RESULT_OVERRUN;
    add[5]  = fire && word.write;
    add[6]  = fire && word.write && word.result == RESULT_UNDERRUN;
    add[7]  = longint'(flags.ta_event) + longint'(flags.dropout_event);
    add[8]  = read ? word.erased_bits : 0;
    add[9]  = read ? word.local_iters : 0;
    add[10] = read && word.global_iters >= 2;
    add[11] = read ? word.corrected_bits : 0;
    add[12] = lost;
    add[13] = rd_lost;
    if (read && (word.result == RESULT_GOOD || word.result == RESULT_UNCORRECTABLE))
      add[SCALARS+(word.local_iters>15?15 : word.local_iters)] = 1;
  endfunction

  // Reference interrupt causes of one clock
  function automatic logic [13:0] causes(input bit fire, input crz_status_t word,
                                         input crz_event_t flags, input bit refused,
                                         input bit lost, input bit rd_lost);
    logic [13:0] set = '0;
    if (fire) begin
      set[0] = !word.write && word.result == RESULT_UNCORRECTABLE;
      set[1] = !word.write && word.result == RESULT_SYNC_MISSED;
      set[2] = !word.write && word.result == RESULT_OVERRUN;
      set[3] = word.write && word.result == RESULT_UNDERRUN;
      set[4] = word.result == RESULT_GATE_ERROR || word.result == RESULT_LENGTH_ERROR;
      set[5] = word.result == RESULT_GATE_OVERLAP;
      set[6] = word.result == RESULT_ABORTED;
      set[7] = word.result == RESULT_ZONE_NOT_READY;
      set[8] = word.result == RESULT_REDECODE_REFUSED;
    end
    set[5] |= flags.gate_overlap;
    set[8] |= flags.redecode_refused || refused;
    set[9] = flags.ta_event || flags.dropout_event;
    set[12] = lost;
    set[13] = rd_lost;
    return set;
  endfunction

  // Follow the DUT clock by clock from the sampled inputs
  always @(posedge clk) begin
    longint unsigned add[COUNTERS];
    bit fire;
    bit complete;
    bit snapshot_write;
    bit clear_write;
    logic [13:0] next_pending;

    if (!rst_n) begin
      foreach (count[i]) count[i] = 0;
      foreach (shadow[i]) shadow[i] = 0;
      irq_status_model = '0;
      irq_pending = '0;
      irq_enable_model = '0;
    end else begin
      if (irq !== |(irq_status_model & irq_enable_model))
        fail($sformatf("irq %0d, expected %0d", irq, |(irq_status_model & irq_enable_model)));

      // A read returns the value of its setup clock
      if (apb.psel && !apb.penable && !apb.pwrite && apb.paddr == IRQ_STATUS)
        irq_read_expected = irq_status_model;

      fire = status.valid && status.ready;
      if (fire) transfers++;
      complete = apb.psel && apb.penable && apb.pready && apb.pwrite && !apb.pslverr;
      snapshot_write = complete && apb.paddr == STATS_CTRL && apb.pwdata[0];
      clear_write = complete && apb.paddr == IRQ_STATUS;
      increments(fire, status.status, events, wr_status_lost, rd_status_lost, add);
      if (rd_status_lost) rd_lost_pulses++;

      // Count, starting the new period with this clock's increment on a snapshot
      if (snapshot_write) begin
        if (fire || events.ta_event || events.dropout_event) snapshots_with_traffic++;
        foreach (count[i]) begin
          shadow[i] = count[i];
          count[i]  = add[i];
        end
      end else begin
        foreach (count[i])
        count[i] = (count[i] + add[i] > COUNT_MAX) ? COUNT_MAX : count[i] + add[i];
      end

      // Interrupt causes land one clock after their source
      next_pending = causes(fire, status.status, events, retain.refused, wr_status_lost,
                            rd_status_lost);
      if (snapshot_write) next_pending[IRQ_STATUS_SNAPSHOT_DONE_LSB] = 1;
      if (clear_write) begin
        if ((apb.pwdata[13:0] & irq_pending) != 0) clear_collisions++;
        irq_status_model = (irq_status_model & ~apb.pwdata[13:0]) | irq_pending;
      end else begin
        irq_status_model |= irq_pending;
      end
      irq_pending = next_pending;
      if (complete && apb.paddr == IRQ_ENABLE) irq_enable_model = apb.pwdata[13:0];
    end
  end

  // Offer random statuses and events
  initial begin
    crz_status_t word;
    int offer_draw;
    int iters_pick;
    logic [5:0] iters_any;
    logic [5:0] iters_low;
    int ready_draw;
    crz_event_t event_draw;
    int refused_draw;
    int wr_lost_draw;
    int rd_lost_draw;
    status.valid = 0;
    status.ready = 0;
    status.status = '0;
    events = '0;
    wr_status_lost = 0;
    rd_status_lost = 0;
    retain.refused = 0;
    wait (running);
    while (running) begin
      @(negedge clk);

      // Draw every value on every clock from the process's own stream, so that plain and
      // coverage builds see the same stimulus
      offer_draw = int'(stimulus.range(99));
      for (int i = 0; i < $bits(word); i += 32) word[i+:32] = stimulus.next();
      word.result = crz_result_e'(stimulus.range(10));
      iters_pick = int'(stimulus.range(3));
      iters_any = 6'(stimulus.next());
      iters_low = 6'(stimulus.range(17));
      ready_draw = int'(stimulus.range(3));
      event_draw = crz_event_t'(stimulus.range(15) & stimulus.range(15));
      refused_draw = int'(stimulus.range(15));
      wr_lost_draw = int'(stimulus.range(15));
      rd_lost_draw = int'(stimulus.range(15));

      // Offer a new status once the last one is taken
      word.local_iters = (iters_pick == 0) ? iters_any : iters_low;
      if (saturate) begin
        word.write = 0;
        word.corrected_bits = '1;
      end
      if (!status.valid || status.ready) begin
        status.valid  = offer_draw < valid_percent;
        status.status = word;
      end

      status.ready = saturate || ready_draw != 0;
      events = saturate ? '0 : event_draw;
      retain.refused = !saturate && refused_draw == 0;
      wr_status_lost = !saturate && wr_lost_draw == 0;
      rd_status_lost = !saturate && rd_lost_draw == 0;
    end
    @(negedge clk);
    status.valid = 0;
    events = '0;
    wr_status_lost = 0;
    rd_status_lost = 0;
    retain.refused = 0;
  end

  // Take a snapshot and compare every counter
  // The first read is set up in the clock after the write's access clock, and the counter read
  // first moves on with every snapshot so that each STAT register is read there.
  task automatic snapshot_and_check(string phase);
    bit error;
    bit read_error[COUNTERS];
    logic [31:0] data[COUNTERS];
    int first;
    first = snapshots % int'(COUNTERS);
    snapshots++;
    bus.write(STATS_CTRL, 1, error, 1);
    if (error) fail("STATS_CTRL write gave PSLVERR");
    for (int n = 0; n < COUNTERS; n++) begin
      int i;
      i = (first + n) % int'(COUNTERS);
      bus.read(stat_offset(i), data[i], read_error[i], 1'(draws.range(1)));
    end
    bus.idle();

    // Compare once the model holds the new snapshot
    for (int i = 0; i < COUNTERS; i++)
      if (read_error[i] || data[i] !== 32'(shadow[i]))
        fail($sformatf("%s: counter %0d reads %h, expected %h%s", phase, i, data[i], shadow[i],
                       i == first ? " (read right after the snapshot)" : ""));
  endtask

  initial begin
    int seed;
    bit error;
    logic [31:0] data;
    int enable_draw;
    logic [31:0] enable_value;

    if (!selected()) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stimulus = new(2 * seed + 1);
    draws = new(2 * seed);
    $display("control_stats: seed %0d", seed);

    zone.take = 0;
    zone.release_fmt = 0;
    zone.release_fmt_bank = 0;
    zone.release_wr = 0;
    zone.release_wr_bank = 0;
    retain.retained = 0;
    retain.retained_seq = '0;
    retain.busy = 0;
    loop_state = '0;
    bus = new(apb);
    bus.draws = draws;
    bus.init();

    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n   = 1;
    running = 1;

    // Random traffic with snapshots at random times
    for (int n = 0; n < 60; n++) begin
      valid_percent = draws.range(100);
      bus.idle(draws.range(300));
      enable_draw  = draws.range(2);
      enable_value = draws.next();
      if (enable_draw == 0) bus.write(IRQ_ENABLE, enable_value, error);
      snapshot_and_check("random");
      bus.read(IRQ_STATUS, data, error);
      if (data[13:0] !== irq_read_expected)
        fail($sformatf("IRQ_STATUS %h, expected %h", data[13:0], irq_read_expected));
      bus.write(IRQ_STATUS, draws.next(), error);
      if (n % 20 == 19)
        $display(
            "control_stats: %0d snapshots, %0d transfers, %0d errors", n + 1, transfers, errors
        );
    end

    // Saturate the corrected-bit counter
    saturate = 1;
    valid_percent = 100;
    snapshot_and_check("before saturation");
    bus.idle(70000);
    snapshot_and_check("saturation");
    if (shadow[11] != COUNT_MAX) fail("corrected-bit counter did not reach saturation");
    saturate = 0;
    running  = 0;
    bus.idle(4);
    snapshot_and_check("after saturation");
    snapshot_and_check("empty period");

    $display("control_stats: %0d transfers, %0d snapshots with traffic in their clock", transfers,
             snapshots_with_traffic);
    $display("control_stats: %0d interrupt clears met a new cause", clear_collisions);
    $display("control_stats: %0d read status drops reported", rd_lost_pulses);
    $display("control_stats: stream states %h and %h", stimulus.state, draws.state);
    if (rd_lost_pulses == 0) fail("no read status drop reported");
    if (snapshots_with_traffic == 0 || clear_collisions == 0)
      fail("snapshot or clear collisions not exercised");
    $display("control_stats: %0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
