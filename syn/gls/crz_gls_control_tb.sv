// Register block gate-level testbench

`timescale 1ns / 10ps

module crz_gls_control_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CLOCKS = 64;
  localparam integer TIMEOUT = 64;
  localparam integer REPORT_ERRORS = 10;
  localparam integer BANK_W = 2 * 563;

  // Register offsets and limits of the register map
  localparam [15:0] CONTROL = 16'h0000;
  localparam [15:0] NEXT_ZONE = 16'h0004;
  localparam [15:0] RETRY = 16'h000C;
  localparam [15:0] IRQ_ENABLE = 16'h0010;
  localparam [15:0] UNMAPPED = 16'h0018;
  localparam [31:0] CONTROL_RW = 32'h0000_003f;
  localparam [31:0] RETRY_MAX = 32'd4;

  reg                  clk;
  reg                  rst_n;
  reg     [      15:0] paddr;
  reg                  psel;
  reg                  penable;
  reg                  pwrite;
  reg     [      31:0] pwdata;
  reg     [       3:0] pstrb;
  reg     [       2:0] pprot;
  wire                 pready;
  wire    [      31:0] prdata;
  wire                 pslverr;
  wire    [BANK_W-1:0] cfg_bank;
  wire    [       5:0] cfg_glb;
  wire                 cfg_chan_rst;
  wire                 zone_active_bank;
  wire    [       3:0] zone_active_zone;
  wire                 zone_pending_valid;
  wire    [       3:0] zone_pending_zone;
  wire                 zone_pending_loading;
  wire    [       2:0] zone_retry;
  reg                  zone_take;
  reg                  zone_release_fmt;
  reg                  zone_release_fmt_bank;
  reg                  zone_release_wr;
  reg                  zone_release_wr_bank;
  wire                 retain_release_cmd;
  wire                 retain_redecode_cmd;
  wire    [      15:0] retain_redecode_seq;
  wire                 retain_redecode_bank;
  wire    [       3:0] retain_redecode_zone;
  wire    [       2:0] retain_redecode_retry;
  reg                  retain_retained;
  reg     [      15:0] retain_retained_seq;
  reg                  retain_busy;
  reg                  retain_refused;
  reg     [     142:0] loop_state;
  reg     [       3:0] events;
  reg                  status_valid;
  reg     [      63:0] status_word;
  reg                  status_ready;
  reg                  wr_status_lost;
  reg                  rd_status_lost;
  wire                 irq;

  integer              checked_clocks;
  integer              unknown_control;
  integer              errors;
  reg     [      31:0] read_data;
  reg                  read_error;

  crz_control_syn u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .pready               (pready),
      .prdata               (prdata),
      .pslverr              (pslverr),
      .cfg_bank             (cfg_bank),
      .cfg_glb              (cfg_glb),
      .cfg_chan_rst         (cfg_chan_rst),
      .zone_active_bank     (zone_active_bank),
      .zone_active_zone     (zone_active_zone),
      .zone_pending_valid   (zone_pending_valid),
      .zone_pending_zone    (zone_pending_zone),
      .zone_pending_loading (zone_pending_loading),
      .zone_retry           (zone_retry),
      .zone_take            (zone_take),
      .zone_release_fmt     (zone_release_fmt),
      .zone_release_fmt_bank(zone_release_fmt_bank),
      .zone_release_wr      (zone_release_wr),
      .zone_release_wr_bank (zone_release_wr_bank),
      .retain_release_cmd   (retain_release_cmd),
      .retain_redecode_cmd  (retain_redecode_cmd),
      .retain_redecode_seq  (retain_redecode_seq),
      .retain_redecode_bank (retain_redecode_bank),
      .retain_redecode_zone (retain_redecode_zone),
      .retain_redecode_retry(retain_redecode_retry),
      .retain_retained      (retain_retained),
      .retain_retained_seq  (retain_retained_seq),
      .retain_busy          (retain_busy),
      .retain_refused       (retain_refused),
      .loop_state           (loop_state),
      .events               (events),
      .status_valid         (status_valid),
      .status_word          (status_word),
      .status_ready         (status_ready),
      .wr_status_lost       (wr_status_lost),
      .rd_status_lost       (rd_status_lost),
      .irq                  (irq)
  );

  initial clk = 1'b0;
  always #1.176 clk = !clk;

  // Check the control outputs at every falling edge after reset
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      checked_clocks = checked_clocks + 1;
      if (^{pready, pslverr, irq, cfg_glb, cfg_chan_rst, zone_active_bank, zone_active_zone,
            zone_pending_valid, zone_pending_zone, zone_pending_loading, zone_retry,
            retain_release_cmd, retain_redecode_cmd} === 1'bx) begin
        if (unknown_control < REPORT_ERRORS)
          $display(
              "clock %0d: unknown control output (pready %b, pslverr %b, irq %b)",
              checked_clocks,
              pready,
              pslverr,
              irq
          );
        unknown_control = unknown_control + 1;
      end
    end
  end

  // Run one APB transfer and wait for pready
  task transfer(input write, input [15:0] address, input [31:0] data);
    integer waited;
    begin
      @(negedge clk);
      paddr   = address;
      pwrite  = write;
      pwdata  = data;
      psel    = 1'b1;
      penable = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      waited  = 0;
      @(posedge clk);
      while (pready !== 1'b1 && waited < TIMEOUT) begin
        waited = waited + 1;
        @(posedge clk);
      end
      if (waited == TIMEOUT) begin
        $display("%0s %h: no pready in %0d clocks", write ? "write" : "read", address, TIMEOUT);
        errors = errors + 1;
      end
      read_data  = prdata;
      read_error = pslverr;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  // Compare a response with the register map
  task expect_response(input [15:0] address, input [31:0] data, input error);
    begin
      if (read_error !== error || read_data !== data) begin
        if (errors < REPORT_ERRORS)
          $display(
              "access %h: data %h pslverr %b, expected %h and %b",
              address,
              read_data,
              read_error,
              data,
              error
          );
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    checked_clocks = -1;
    unknown_control = 0;
    errors = 0;

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n = 1'b0;
    {paddr, psel, penable, pwrite, pwdata, pstrb, pprot} = 'x;
    {zone_take, zone_release_fmt, zone_release_fmt_bank, zone_release_wr, zone_release_wr_bank} = 'x;
    {retain_retained, retain_retained_seq, retain_busy, retain_refused} = 'x;
    {loop_state, events, status_valid, status_word, status_ready} = 'x;
    {wr_status_lost, rd_status_lost} = 'x;
    repeat (RESET_CYCLES) @(negedge clk);

    // Release reset with idle inputs
    rst_n = 1'b1;
    {paddr, psel, penable, pwrite, pwdata, pprot} = 0;
    pstrb = 4'hf;
    {zone_take, zone_release_fmt, zone_release_fmt_bank, zone_release_wr, zone_release_wr_bank} = 0;
    {retain_retained, retain_retained_seq, retain_busy, retain_refused} = 0;
    {loop_state, events, status_valid, status_word, status_ready} = 0;
    {wr_status_lost, rd_status_lost} = 0;
    checked_clocks = 0;
    $display("gls: reset released");
    repeat (IDLE_CLOCKS) @(negedge clk);

    // Read the reset values, then write and read back the plain registers
    transfer(1'b0, CONTROL, 0);
    expect_response(CONTROL, 0, 1'b0);
    transfer(1'b0, NEXT_ZONE, 0);
    expect_response(NEXT_ZONE, 0, 1'b0);
    transfer(1'b0, RETRY, 0);
    expect_response(RETRY, 0, 1'b0);
    transfer(1'b0, IRQ_ENABLE, 0);
    expect_response(IRQ_ENABLE, 0, 1'b0);
    transfer(1'b1, CONTROL, 32'hffff_feff);
    transfer(1'b0, CONTROL, 0);
    expect_response(CONTROL, CONTROL_RW, 1'b0);
    transfer(1'b1, RETRY, RETRY_MAX);
    transfer(1'b0, RETRY, 0);
    expect_response(RETRY, RETRY_MAX, 1'b0);
    transfer(1'b1, RETRY, RETRY_MAX + 1);
    expect_response(RETRY, 0, 1'b1);
    transfer(1'b0, RETRY, 0);
    expect_response(RETRY, RETRY_MAX, 1'b0);
    transfer(1'b0, UNMAPPED, 0);
    expect_response(UNMAPPED, 0, 1'b1);
    $display("gls: register accesses done");
    repeat (IDLE_CLOCKS) @(negedge clk);

    $display("gls: %0d clocks checked, %0d unknown control clocks, %0d access errors",
             checked_clocks, unknown_control, errors);
    if (unknown_control == 0 && errors == 0 && checked_clocks > 2 * IDLE_CLOCKS)
      $display("GLS PASSED");
    else $display("GLS FAILED");
    $finish;
  end

endmodule
