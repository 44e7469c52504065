// Register map check against the generated description

module crz_control_regs_tb #(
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
  logic [31:0] model[REG_COUNT];
  logic [31:0] table_model[logic [15:0]];

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("ERROR: %s", message);
  endfunction

  function automatic bit is_mapped(logic [15:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    if (addr >= ZONE_TABLE && addr < ZONE_TABLE + ZONE_STRIDE * 16'(ZONE_COUNT)) return 1;
    for (int i = 0; i < REG_COUNT; i++) if (reg_info(i).offset == addr) return 1;
    return 0;
  endfunction

  // Read every register and compare with the model
  task automatic check_all(string phase);
    logic [31:0] data;
    bit error;
    for (int i = 0; i < REG_COUNT; i++) begin
      crz_reg_t r;
      r = reg_info(i);
      bus.read(r.offset, data, error);
      if (error) fail($sformatf("%s: read of %s gave PSLVERR", phase, r.name));
      if (data !== model[i])
        fail($sformatf("%s: %s reads %h, expected %h", phase, r.name, data, model[i]));
    end
  endtask

  task automatic unmapped_access(logic [15:0] addr);
    logic [31:0] data;
    bit error;
    bus.read(addr, data, error);
    if (!error || data !== '0)
      fail($sformatf("read of unmapped %h: pslverr %0d data %h", addr, error, data));
    bus.write(addr, $urandom, error);
    if (!error) fail($sformatf("write of unmapped %h gave no PSLVERR", addr));
  endtask

  initial begin
    int seed;
    logic [31:0] data;
    logic [31:0] value;
    bit error;
    int unmapped;

    if (!selected()) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("control_regs: seed %0d, %0d registers", seed, REG_COUNT);

    // Hold every input idle
    zone.take = 0;
    zone.release_fmt = 0;
    zone.release_fmt_bank = 0;
    zone.release_wr = 0;
    zone.release_wr_bank = 0;
    retain.retained = 0;
    retain.retained_seq = '0;
    retain.busy = 0;
    retain.refused = 0;
    status.valid = 0;
    status.ready = 1;
    status.status = '0;
    // Drive the live codes at the loops' reset values
    loop_state = '0;
    loop_state.gain_code = 8'd128;
    events = '0;
    bus = new(apb);
    bus.init();

    // Reset, then read in the first clock after it
    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    for (int i = 0; i < REG_COUNT; i++) model[i] = reg_info(i).reset;
    check_all("reset");
    $display("control_regs: reset values checked");

    // Write every plain register with random data
    for (int i = 0; i < REG_COUNT; i++) begin
      crz_reg_t r;
      r = reg_info(i);
      if (!r.writable || r.side_effect) continue;
      value = $urandom & ~(r.w1s_mask | r.cmd_mask);
      if (r.limit_mask != 0 && (value & r.limit_mask) > r.limit_max)
        value = (value & ~r.limit_mask) | r.limit_max;
      bus.write(r.offset, value, error);
      if (error) fail($sformatf("write of %s gave PSLVERR", r.name));
      model[i] = (value & r.rw_mask) | (model[i] & r.ro_mask) | (model[i] & r.w1c_mask & ~value);
    end
    check_all("read/write");
    $display("control_regs: read/write masks checked");

    // Write every read-only register
    for (int i = 0; i < REG_COUNT; i++) begin
      crz_reg_t r;
      r = reg_info(i);
      if (r.writable) continue;
      bus.write(r.offset, $urandom, error);
      if (!error) fail($sformatf("write of read-only %s gave no PSLVERR", r.name));
    end
    check_all("read-only");
    $display("control_regs: read-only registers checked");

    // Write values above a field limit
    for (int i = 0; i < REG_COUNT; i++) begin
      crz_reg_t r;
      r = reg_info(i);
      if (r.limit_mask == 0) continue;
      for (int n = 0; n < 4; n++) begin
        value = $urandom & ~(r.w1s_mask | r.cmd_mask);
        value = (value & ~r.limit_mask) |
            (r.limit_mask & (r.limit_max + (1 << $clog2(r.limit_mask & -r.limit_mask)) * (n + 1)));
        if ((value & r.limit_mask) <= r.limit_max) continue;
        bus.write(r.offset, value, error);
        if (!error)
          fail($sformatf("write of %h to %s above its limit gave no PSLVERR", value, r.name));
      end
    end
    check_all("limit");
    $display("control_regs: field limits checked");

    // Probe unmapped and unaligned addresses
    unmapped = 0;
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      if (is_mapped(16'(addr))) continue;
      unmapped_access(16'(addr));
      unmapped++;
    end
    for (int n = 0; n < 200; n++) begin
      logic [15:0] addr;
      addr = 16'($urandom_range('hFFFC, 'h2000)) & 16'hFFFC;
      unmapped_access(addr);
      unmapped++;
    end
    for (int i = 0; i < REG_COUNT; i++) begin
      unmapped_access(reg_info(i).offset + 16'($urandom_range(3, 1)));
      unmapped++;
    end
    for (int n = 0; n < 32; n++) begin
      unmapped_access(ZONE_TABLE + 16'($urandom_range('hFFF, 0)) | 16'($urandom_range(3, 1)));
      unmapped++;
    end
    check_all("unmapped");
    $display("control_regs: %0d unmapped or unaligned addresses checked", unmapped);

    // Fill and read back the zone table
    for (int n = 0; n < 400; n++) begin
      logic [15:0] addr;
      addr  = ZONE_TABLE + 16'($urandom_range('hFFF, 0) & 'hFFC);
      value = $urandom;
      bus.write(addr, value, error, 1'($urandom_range(1)));
      if (error) fail($sformatf("zone table write at %h gave PSLVERR", addr));
      table_model[addr] = value;
    end
    foreach (table_model[addr]) begin
      bus.read(addr, data, error, 1'($urandom_range(1)));
      if (error || data !== table_model[addr])
        fail($sformatf(
             "zone table %h reads %h pslverr %0d, expected %h", addr, data, error, table_model[addr]
             ));
    end
    bus.idle();
    check_all("zone table");
    $display("control_regs: %0d zone table words checked, longest wait %0d clocks",
             table_model.num(), bus.max_wait);

    $display("control_regs: %0d transfers, %0d errors", bus.transfers, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
