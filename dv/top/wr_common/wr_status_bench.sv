// Write statuses with the status port held off

module wr_status_bench #(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    crz_tb_if bus
);
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;
  import crz_tb_pkg::*;

  import "DPI-C" crz_dpi_wr_status = function int crz_model_wr_status(input int event_code);


  localparam int unsigned SECTOR_CLOCKS = (SECTOR_BITS + LANES - 1) / LANES;
  localparam int unsigned WRITE_HOLD = SECTOR_CLOCKS + 32;
  localparam int unsigned ENCODE_WAIT = 2000;
  localparam int unsigned UNDERRUN_HOLD = 20;
  localparam int unsigned BURST = 8;
  localparam int unsigned HELD_AT_PORT = 5;

  // The interrupt must follow a drop within this many clocks of the gate rise. It covers the
  // gate qualification and the three clocks the specification allows after the drop.
  localparam longint IRQ_WINDOW = 16;

  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_CTRL = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_WR_STATUS_LOST = 16'h0130;
  localparam int IRQ_WR_STATUS_LOST = 12;
  localparam logic [31:0] LOST_BIT = 32'(1) << IRQ_WR_STATUS_LOST;

  // Model events
  localparam int QUEUE_RESET = 0;
  localparam int QUEUE_DECIDE = 1;
  localparam int QUEUE_TAKE = 2;
  localparam int QUEUE_LOST = 3;
  localparam int QUEUE_SOFT_RESET = 4;

  typedef struct {
    string name;
    int seq;
    crz_result_e result;
    bit kept;
  } gate_t;

  localparam longint CLOCK_LIMIT = 16 * SECTOR_CLOCKS + 200000;

  crz_tb_env env;
  crz_tb_wr_checker sector_check;
  gate_t gates[$];
  int seed;
  int failures;
  int write_seq;
  int taken;

  // A snapshot clears the counter, so it is compared with the drops since the last one
  int lost_before;

  function automatic void fail(string text);
    $display("wr_status: ERROR at clock %0d: %s", crz_tb_clock(), text);
    failures++;
  endfunction

  function automatic void note(string text);
    $display("wr_status: clock %0d: %s", crz_tb_clock(), text);
  endfunction

  // Tell the model about every write status the port takes
  crz_status_t port_status;
  assign port_status = crz_status_t'(bus.m_axis_st_tdata);

  always @(posedge clk) begin
    if (env != null && bus.rst_n && bus.m_axis_st_tvalid && bus.m_axis_st_tready &&
        port_status.write) begin
      if (crz_model_wr_status(QUEUE_TAKE) == 0)
        fail("the port sent a write status that the model does not hold");
      taken++;
    end
  end

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit error;
    env.apb.write(addr, data, error);
    if (error) fail($sformatf("PSLVERR on the write of %04h", addr));
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    env.apb.read(addr, data, error);
    if (error) fail($sformatf("PSLVERR on the read of %04h", addr));
  endtask

  function automatic crz_tb_packet send();
    crz_tb_packet packet = new();
    for (int w = 0; w < SECTOR_WORDS; w++) packet.words.push_back($urandom());
    env.wr_source.send(packet);
    return packet;
  endfunction

  task automatic wait_encoded(crz_tb_packet packet);
    while (packet.last_clock < 0) env.wait_clocks(1);
    while (env.clock() < packet.last_clock + ENCODE_WAIT) env.wait_clocks(1);
  endtask

  // One gate whose status the model decides when the gate rises or its write ends
  function automatic void decided(string name, crz_result_e result);
    gate_t item;
    item.name = name;
    item.seq = write_seq;
    item.result = result;
    item.kept = crz_model_wr_status(QUEUE_DECIDE) != 0;
    write_seq++;
    gates.push_back(item);
    note($sformatf("%s: seq %0d %s, %s", name, item.seq, item.result.name(),
                   item.kept ? "kept" : "dropped"));
  endfunction

  // The newest queued statuses, behind the one at the port, turn ABORTED at a soft reset
  function automatic void turn_aborted(int count);
    for (int i = gates.size() - 1; i >= 0 && count > 0; i--) begin
      if (!gates[i].kept) continue;
      gates[i].result = RESULT_ABORTED;
      note($sformatf("%s: seq %0d queued at the soft reset, now ABORTED", gates[i].name,
                     gates[i].seq));
      count--;
    end
  endfunction

  // Underrun gate, decided when it rises, with a check on irq around a drop
  task automatic underrun_gate(string name);
    longint rise;
    bit was_high = bus.irq;

    fork
      env.gates.pulse(1, UNDERRUN_HOLD, rise);
      begin
        longint seen;
        @(posedge bus.wr_gate);
        seen = env.clock();
        decided(name, RESULT_UNDERRUN);
        if (!gates[$].kept && !was_high) begin
          while (!bus.irq && env.clock() < seen + IRQ_WINDOW) @(posedge clk);
          if (!bus.irq) fail($sformatf("%s: irq low %0d clocks after the dropped gate rose", name,
                                       IRQ_WINDOW));
          else note($sformatf("%s: irq high %0d clocks after the gate rose", name, env.clock() - seen));
        end
      end
    join
    if (gates[$].kept && bus.irq && !was_high)
      fail($sformatf("%s: irq high with no status dropped", name));
  endtask

  // Release the port and compare the statuses with the kept gates
  task automatic drain(int first_gate);
    crz_tb_status got[$];
    int want = 0;
    int index = 0;

    for (int i = first_gate; i < gates.size(); i++) want += gates[i].kept;
    env.status_sink.stall_percent = 30;
    for (int t = 0; t < 20000; t++) begin
      env.status_sink.select(1, got);
      if (got.size() >= want) break;
      env.wait_clocks(1);
    end
    env.wait_clocks(200);
    env.status_sink.select(1, got);
    foreach (got[i])
      note($sformatf("taken: seq %0d result %0d at clock %0d", got[i].status.seq,
                     got[i].status.result, got[i].clock));
    if (got.size() != want) fail($sformatf("%0d write statuses, expected %0d", got.size(), want));
    for (int i = first_gate; i < gates.size(); i++) begin
      if (!gates[i].kept) continue;
      if (index >= got.size()) begin
        fail($sformatf("%s: no status", gates[i].name));
      end else if (got[index].status.seq != SEQ_W'(gates[i].seq) ||
                   got[index].status.result != gates[i].result) begin
        fail($sformatf(
             "%s: status seq %0d result %0d, expected seq %0d result %0d",
             gates[i].name,
             got[index].status.seq,
             got[index].status.result,
             gates[i].seq,
             gates[i].result
             ));
      end
      index++;
    end
    note($sformatf("%0d write statuses taken, seqs in order with the dropped ones missing",
                   got.size()));
    env.status_sink.statuses.delete();
  endtask

  // Counter snapshot and sticky cause against the model
  task automatic check_lost(string name, bit cause);
    logic [31:0] data;
    reg_write(REG_STATS_CTRL, 1);
    reg_read(REG_STAT_WR_STATUS_LOST, data);
    if (data != 32'(crz_model_wr_status(QUEUE_LOST) - lost_before))
      fail($sformatf("%s: STAT_WR_STATUS_LOST reads %0d, model %0d", name, data,
                     crz_model_wr_status(QUEUE_LOST) - lost_before));
    else note($sformatf("%s: STAT_WR_STATUS_LOST %0d", name, data));
    lost_before = crz_model_wr_status(QUEUE_LOST);
    reg_read(REG_IRQ_STATUS, data);
    if (data[IRQ_WR_STATUS_LOST] != cause)
      fail($sformatf("%s: WR_STATUS_LOST cause %0d, expected %0d", name,
                     data[IRQ_WR_STATUS_LOST], cause));
    if (bus.irq != cause) fail($sformatf("%s: irq %0d, expected %0d", name, bus.irq, cause));
    if (cause) begin
      reg_write(REG_IRQ_STATUS, LOST_BIT);
      env.wait_clocks(2);
      reg_read(REG_IRQ_STATUS, data);
      if (data[IRQ_WR_STATUS_LOST] || bus.irq)
        fail($sformatf("%s: cause %0d irq %0d after the clear", name, data[IRQ_WR_STATUS_LOST],
                       bus.irq));
    end
  endtask

  // A good write that is checked bit by bit
  task automatic good_write(string name);
    crz_tb_packet packet = send();
    longint rise;
    int count_before = env.wr_monitor.sectors.size();

    wait_encoded(packet);
    fork
      env.gates.pulse(1, WRITE_HOLD, rise);
      begin
        @(posedge bus.wr_enable);
        @(negedge bus.wr_enable);
        decided(name, RESULT_GOOD);
      end
    join
    env.wait_clocks(50);
    if (env.wr_monitor.sectors.size() != count_before + 1) fail($sformatf("%s: nothing written", name));
    else if (sector_check.check(env.wr_monitor.sectors[count_before], packet, name) != 0)
      fail($sformatf("%s: not written bit-exact", name));
  endtask

  // Hold the port off through a written sector and a burst of underruns
  task automatic burst();
    int first = gates.size();
    crz_tb_packet junk[$];

    note("status port held off");
    env.status_sink.stall_percent = 100;
    good_write("written");
    for (int g = 1; g < BURST; g++) underrun_gate($sformatf("underrun %0d", g));
    env.wait_clocks(20);
    drain(first);
    check_lost("burst", 1);

    // The underrun gates take the next packets, so the following gate writes a fresh one
    for (int g = 1; g < BURST; g++) junk.push_back(send());
    while (junk[$].last_clock < 0) env.wait_clocks(1);
    first = gates.size();
    good_write("after the burst");
    drain(first);
  endtask

  // A soft reset cuts a write while the queue is full
  task automatic soft_reset_drop();
    int first = gates.size();
    crz_tb_packet packet;
    longint rise;
    bit error;

    note("status port held off, queue filled, then a write cut by a soft reset");
    env.status_sink.stall_percent = 100;
    for (int g = 0; g < HELD_AT_PORT; g++) underrun_gate($sformatf("filler %0d", g));
    for (int g = 0; g < HELD_AT_PORT; g++) void'(send());
    packet = send();
    wait_encoded(packet);
    fork
      env.gates.pulse(1, WRITE_HOLD, rise);
      begin
        env.wait_clocks(1000);
        env.apb.write(REG_CONTROL, 32'(1) << CONTROL_CHAN_RESET, error);
        if (error) fail("PSLVERR on CHAN_RESET");
        turn_aborted(crz_model_wr_status(QUEUE_SOFT_RESET));
        decided("cut by the soft reset", RESULT_ABORTED);
        env.wait_clocks(IRQ_WINDOW);
        if (!bus.irq) fail("irq low after the ABORTED status met a full queue");
      end
    join
    env.wait_clocks(20);
    drain(first);
    check_lost("soft reset", 1);
    first = gates.size();
    good_write("after the soft reset");
    drain(first);
  endtask

  // A hard reset empties the queue and counts nothing
  task automatic hard_reset_empties();
    crz_tb_status got[$];

    note("status port held off, three statuses queued, then rst_n");
    env.status_sink.stall_percent = 100;
    for (int g = 0; g < 3; g++) underrun_gate($sformatf("before rst_n %0d", g));
    for (int g = 0; g < 3; g++) void'(send());
    while (env.wr_source.busy()) env.wait_clocks(1);
    env.reset(8);
    void'(crz_model_wr_status(QUEUE_RESET));
    lost_before = 0;
    gates.delete();
    write_seq = 0;
    env.status_sink.stall_percent = 30;
    env.wait_clocks(500);
    env.status_sink.select(1, got);
    if (got.size() != 0) fail($sformatf("%0d write statuses after rst_n", got.size()));
    reg_write(REG_IRQ_ENABLE, LOST_BIT);
    check_lost("rst_n", 0);
    good_write("after rst_n");
    drain(0);
  endtask

  task run_bench(output int problems);
    logic [31:0] image[ZONE_WORDS];
    bit error;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("wr_status: %0d lanes, seed %0d", LANES, seed);
    failures = 0;
    write_seq = 0;
    taken = 0;
    lost_before = 0;

    env = new(bus, LANES, seed);
    sector_check = new(LANES);
    env.start();
    env.reset(8);
    void'(crz_model_wr_status(QUEUE_RESET));
    image = ZONE_DEFAULTS;
    env.load_zone(0, image, error);
    if (error) fail("PSLVERR on the zone load");
    reg_write(REG_IRQ_ENABLE, LOST_BIT);

    burst();
    soft_reset_drop();
    hard_reset_empties();

    note($sformatf("%0d write statuses taken in all", taken));
    problems = failures;
  endtask
endmodule
