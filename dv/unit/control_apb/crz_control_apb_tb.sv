// APB traffic against a register model, resets and the soft-reset pulse

module crz_control_apb_tb #(
    parameter string BENCH = ""
);
  import crz_pkg::*;
  import crz_regs_tb_pkg::*;
  import crz_control_tb_pkg::*;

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

  // Register model
  logic [5:0] control_bits;
  int chan_remaining;
  logic [3:0] next_zone;
  logic [2:0] retry;
  logic [13:0] irq_enable;
  logic [31:0] table_model[logic [11:0]];
  crz_loop_state_t loop_before;
  logic retained_before;
  logic busy_before;
  logic [15:0] retained_seq_before;
  logic expect_release;
  logic expect_redecode;
  logic [15:0] expect_seq;
  logic [15:0] last_seq;

  // Expected response, fixed in the setup clock
  logic [31:0] expected_data;
  bit expected_error;
  bit expected_known;

  // Soft-reset pulse measurement
  int pulse_length = 0;
  int last_pulse = 0;
  int pulses = 0;
  int control_writes = 0;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("ERROR: %t: %s", $time, message);
  endfunction

  function automatic bit mapped_register(logic [15:0] addr);
    for (int i = 0; i < REG_COUNT; i++) if (reg_info(i).offset == addr) return 1;
    return 0;
  endfunction

  function automatic bit writable_register(logic [15:0] addr);
    for (int i = 0; i < REG_COUNT; i++) if (reg_info(i).offset == addr) return reg_info(i).writable;
    return 0;
  endfunction

  function automatic bit in_table(logic [15:0] addr);
    return addr[1:0] == 0 && addr >= ZONE_TABLE && addr < ZONE_TABLE + ZONE_STRIDE * 16'(ZONE_COUNT);
  endfunction

  // Reference value of a register, without the volatile zone and interrupt state
  function automatic void model_read(input logic [15:0] addr, output logic [31:0] data,
                                     output bit known);
    data  = '0;
    known = 1;
    if (in_table(addr)) begin
      if (table_model.exists(addr[11:0])) data = table_model[addr[11:0]];
      else known = 0;
    end else begin
      case (addr)
        CONTROL: data = {23'b0, chan_remaining > 0, 2'b0, control_bits};
        NEXT_ZONE: data = 32'(next_zone);
        RETRY: data = 32'(retry);
        IRQ_ENABLE: data = 32'(irq_enable);
        ZONE_STATUS, IRQ_STATUS: known = 0;
        RETAIN_STATUS: data = {retained_seq_before, 14'b0, busy_before, retained_before};
        LOOP_CODES: data = {17'b0, loop_before.phase_code, loop_before.gain_code};
        LOOP_FREQ: data = 32'($signed(loop_before.freq));
        LOOP_DC_OFFSET: data = 32'($signed(loop_before.dc_offset));
        default: begin
          if (addr >= EQ_TAP_0 && addr <= EQ_TAP_9)
            data = 32'($signed(loop_before.eq_taps[(addr-EQ_TAP_0)/4]));
        end
      endcase
    end
  endfunction

  function automatic bit model_error(logic [15:0] addr, bit write, logic [31:0] wdata);
    if (in_table(addr)) return 0;
    if (!mapped_register(addr)) return 1;
    if (write && !writable_register(addr)) return 1;
    if (write && addr == RETRY && wdata[2:0] > 4) return 1;
    return 0;
  endfunction

  task automatic reset_model();
    control_bits = '0;
    chan_remaining = 0;
    next_zone = '0;
    retry = '0;
    irq_enable = '0;
    expect_release = 0;
    expect_redecode = 0;
    expected_known = 0;
    last_seq = '0;
  endtask

  // Follow every clock
  always @(posedge clk) begin
    bit complete;
    if (!rst_n) begin
      reset_model();
      if (apb.pready !== 1'b0) fail("pready high during reset");
    end else begin
      // Soft reset lasts while the model counts
      if (cfg.chan_rst !== (chan_remaining > 0))
        fail($sformatf("chan_rst %0d, expected %0d", cfg.chan_rst, chan_remaining > 0));
      if (cfg.chan_rst) pulse_length++;
      else if (pulse_length > 0) begin
        last_pulse = pulse_length;
        pulses++;
        pulse_length = 0;
      end

      // Commands appear in the clock after the write
      if (retain.release_cmd !== expect_release) fail("release_cmd mismatch");
      if (retain.redecode_cmd !== expect_redecode) fail("redecode_cmd mismatch");
      if (retain.redecode_seq !== last_seq) fail("redecode_seq mismatch");
      if (cfg.glb.eq_adapt !== control_bits[0] || cfg.glb.gain_freeze !== control_bits[1]
          || cfg.glb.timing_freeze !== control_bits[2] || cfg.glb.dc_freeze !== control_bits[3]
          || cfg.glb.precomp_enable !== control_bits[4]
          || cfg.glb.redecode_allowed !== control_bits[5])
        fail("cfg.glb differs from CONTROL");
      if (zone.retry !== crz_retry_e'(retry)) fail("zone.retry differs from RETRY");
      expect_release  = 0;
      expect_redecode = 0;

      // Fix the response in the setup clock
      if (apb.psel && !apb.penable) begin
        model_read(apb.paddr, expected_data, expected_known);
        expected_error = model_error(apb.paddr, apb.pwrite, apb.pwdata);
        if (expected_error || apb.pwrite) expected_data = '0;
      end

      if (chan_remaining > 0) chan_remaining--;

      // Apply a completed write
      complete = apb.psel && apb.penable && apb.pready;
      if (complete && apb.pwrite && !model_error(apb.paddr, 1, apb.pwdata)) begin
        if (in_table(apb.paddr)) table_model[apb.paddr[11:0]] = apb.pwdata;
        else
          case (apb.paddr)
            CONTROL: begin
              control_writes++;
              control_bits = apb.pwdata[5:0];
              if (apb.pwdata[8]) chan_remaining = CHAN_RESET_CLOCKS;
            end
            NEXT_ZONE: next_zone = apb.pwdata[3:0];
            RETRY: retry = apb.pwdata[2:0];
            IRQ_ENABLE: irq_enable = apb.pwdata[13:0];
            RETAIN_RELEASE: expect_release = apb.pwdata[0];
            REDECODE: begin
              expect_redecode = apb.pwdata[0];
              if (apb.pwdata[0]) last_seq = apb.pwdata[31:16];
            end
            default: ;
          endcase
      end
    end
    loop_before = loop_state;
    retained_before = retain.retained;
    busy_before = retain.busy;
    retained_seq_before = retain.retained_seq;
  end

  // Change the live inputs now and then
  initial begin
    loop_state = '0;
    retain.retained = 0;
    retain.retained_seq = '0;
    retain.busy = 0;
    forever begin
      @(negedge clk);
      if ($urandom_range(7) == 0) begin
        for (int i = 0; i < $bits(loop_state); i += 32) loop_state[i+:32] = $urandom;
        retain.retained = 1'($urandom);
        retain.busy = 1'($urandom);
        retain.retained_seq = 16'($urandom);
      end
    end
  end

  task automatic checked(bit write, logic [15:0] addr, logic [31:0] wdata, bit chain = 0,
                         bit now = 0);
    logic [31:0] data;
    bit error;
    if (write) bus.write(addr, wdata, error, chain, now);
    else bus.read(addr, data, error, chain, now);
    if (error !== expected_error)
      fail($sformatf(
           "%s %h: pslverr %0d, expected %0d", write ? "write" : "read", addr, error, expected_error
           ));
    if (!write && expected_known && data !== expected_data)
      fail($sformatf("read %h: %h, expected %h", addr, data, expected_data));
  endtask

  function automatic logic [15:0] random_address();
    case ($urandom_range(
        5
    ))
      0, 1: return reg_info($urandom_range(REG_COUNT - 1)).offset;
      2: return ZONE_TABLE + 16'($urandom_range('hFFF) & 'hFFC);
      3: return ZONE_TABLE + 16'($urandom_range(3) * 'h100 + $urandom_range(7) * 4);
      4: return CONTROL + 16'($urandom_range(3) * 4);
      default: return 16'($urandom);
    endcase
  endfunction

  initial begin
    int seed;
    logic [31:0] data;
    bit error;

    if (!selected()) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("control_apb: seed %0d", seed);

    zone.take = 0;
    zone.release_fmt = 0;
    zone.release_fmt_bank = 0;
    zone.release_wr = 0;
    zone.release_wr_bank = 0;
    retain.refused = 0;
    status.valid = 0;
    status.ready = 1;
    status.status = '0;
    events = '0;
    bus = new(apb);
    bus.init();

    // Access in the first clock after reset
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    checked(1, CONTROL, 32'h0000_002A, 0, 1);
    checked(0, CONTROL, '0);
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    checked(0, CONTROL, '0, 0, 1);
    if (bus.transfers != 3) fail("first-clock accesses did not complete");
    $display("control_apb: accesses in the first clock after reset checked");

    // Soft-reset pulse, alone and restarted while it runs
    checked(1, CONTROL, 32'h100);
    repeat (30) @(negedge clk);
    if (pulses != 1 || last_pulse != CHAN_RESET_CLOCKS)
      fail($sformatf("soft reset lasted %0d clocks", last_pulse));
    checked(1, CONTROL, 32'h100);
    bus.idle(5);
    checked(0, CONTROL, '0);
    checked(1, CONTROL, 32'h101);
    repeat (30) @(negedge clk);
    if (pulses != 2 || last_pulse <= CHAN_RESET_CLOCKS)
      fail($sformatf("restarted soft reset lasted %0d clocks", last_pulse));
    $display("control_apb: soft-reset pulses of %0d and %0d clocks", CHAN_RESET_CLOCKS, last_pulse);

    // Reset during a table read with the transfer given up
    checked(1, ZONE_TABLE + 16'h10, 32'h1234_5678);
    checked(1, CONTROL, 32'h3F);
    @(negedge clk);
    apb.psel = 1;
    apb.penable = 0;
    apb.pwrite = 0;
    apb.paddr = ZONE_TABLE + 16'h10;
    @(negedge clk);
    apb.penable = 1;
    rst_n = 0;
    @(negedge clk);
    apb.psel = 0;
    apb.penable = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    checked(0, CONTROL, '0, 0, 1);
    checked(0, ZONE_TABLE + 16'h10, '0);
    $display("control_apb: reset in mid-access with the transfer abandoned checked");

    // Reset during a write with the transfer held through reset
    @(negedge clk);
    apb.psel = 1;
    apb.penable = 0;
    apb.pwrite = 1;
    apb.paddr = IRQ_ENABLE;
    apb.pwdata = 32'hABC;
    rst_n = 0;
    @(negedge clk);
    apb.penable = 1;
    repeat (3) @(negedge clk);
    rst_n = 1;
    while (apb.pready !== 1'b1) @(negedge clk);
    if (apb.pslverr) fail("held write after reset gave PSLVERR");
    bus.idle();
    checked(0, IRQ_ENABLE, '0);
    if (irq_enable !== 12'hABC) fail("held write after reset was not applied once");
    $display("control_apb: reset in mid-access with the transfer held checked");

    // Reset in the access clock of a table write, dropped and then held
    checked(1, ZONE_TABLE + 16'h20, 32'h1111_1111);
    @(negedge clk);
    apb.psel = 1;
    apb.penable = 0;
    apb.pwrite = 1;
    apb.paddr = ZONE_TABLE + 16'h20;
    apb.pwdata = 32'h2222_2222;
    @(negedge clk);
    apb.penable = 1;
    rst_n = 0;
    @(negedge clk);
    apb.psel = 0;
    apb.penable = 0;
    rst_n = 1;
    checked(0, ZONE_TABLE + 16'h20, '0, 0, 1);
    @(negedge clk);
    apb.psel = 1;
    apb.penable = 0;
    apb.pwrite = 1;
    apb.paddr = ZONE_TABLE + 16'h20;
    apb.pwdata = 32'h3333_3333;
    @(negedge clk);
    apb.penable = 1;
    rst_n = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    while (apb.pready !== 1'b1) @(negedge clk);
    bus.idle();
    checked(0, ZONE_TABLE + 16'h20, '0);
    $display("control_apb: reset in the access clock of a table write checked");

    // Random traffic, back to back or with gaps
    for (int n = 0; n < 4000; n++) begin
      logic [15:0] addr;
      logic [31:0] value;
      addr  = random_address();
      value = $urandom;
      if (addr == CONTROL && $urandom_range(7) != 0) value[8] = 0;
      if (addr == RETRY && $urandom_range(1)) value[2:0] = 3'($urandom_range(4));
      checked(1'($urandom_range(1)), addr, value, 1'($urandom_range(1)));
      if ($urandom_range(9) == 0) bus.idle($urandom_range(5));
      if (n % 1000 == 999)
        $display(
            "control_apb: %0d random transfers, %0d soft resets, %0d errors", n + 1, pulses, errors
        );
    end
    bus.idle();

    $display("control_apb: %0d CONTROL writes", control_writes);
    $display("control_apb: %0d transfers, longest wait %0d clocks, %0d errors", bus.transfers,
             bus.max_wait, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
