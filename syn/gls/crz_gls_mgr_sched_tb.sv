// Scheduler gate-level testbench

`timescale 1ns / 10ps

module crz_gls_mgr_sched_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CLOCKS = 64;
  localparam integer TIMEOUT = 16;
  localparam integer REPORT_ERRORS = 10;

  // Widths of the package types, which the netlist ports carry as plain vectors
  localparam integer LLR_SLOTS = 3;
  localparam integer APRIORI_SLOTS = 2;
  localparam integer OUTPUT_SLOTS = 2;
  localparam integer TIME_W = 16;
  localparam integer MARGIN_W = 18;
  localparam integer ORDER_W = 8;
  localparam integer ITER_W = 6;
  localparam integer STATE_W = 3;
  localparam integer CTX_W = 319;
  localparam integer JOB_W = 28;
  localparam integer DONE_W = 25;

  // Sector states and the LLR slot field of a job
  localparam [STATE_W-1:0] SECTOR_WAIT = 3'd0;
  localparam [STATE_W-1:0] SECTOR_RUNNING = 3'd2;
  localparam integer JOB_SLOT_LOW = 10;

  `include "crz_gls_mgr_table_nets.svh"

  logic                                      job_req_valid;
  logic   [        JOB_W-1:0]                job_req;
  logic                                      job_stop;
  logic   [    LLR_SLOTS-1:0]                job_stop_slots;
  logic                                      job_req_ready;
  logic                                      job_done_valid;
  logic   [       DONE_W-1:0]                job_done;
  logic                                      alloc_req;
  logic                                      retained_valid;
  logic                                      redecode_accepted;
  logic                                      redecode_abandon;
  logic                                      redecode_push;
  logic                                      retain_release;
  logic                                      replay_reader_busy;
  logic                                      erase_busy;
  logic   [              1:0]                erase_slot;
  logic                                      erase_done;
  logic                                      replay_start_q;
  logic   [              1:0]                replay_slot_q;
  logic                                      replay_zero_q;
  logic                                      replay_cut;
  logic                                      redecode_running;
  logic                                      redecode_result;
  logic                                      finish_ok;
  logic   [       ITER_W-1:0]                finish_iters;
  logic   [             15:0]                finish_corrected;
  logic                                      finish_data;
  logic                                      finish_second;
  logic                                      finish_retain;
  logic                                      erase_start;
  logic   [              1:0]                erase_pick;
  logic                                      erase_pick_ap;

  integer                                    checked_clocks;
  integer                                    unknown_control;
  integer                                    errors;
  integer                                    waited;
  integer                                    offers;

  crz_mgr_sched_syn u_dut (.*);

  initial clk = 1'b0;
  always #1.1765 clk = !clk;

  // Check the control outputs at every falling edge after reset
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      checked_clocks = checked_clocks + 1;
      if (^{offer, taken, done_final, done_replay, done_redecode, replay_start, redecode_start,
            redecode_cancel, is_redecode, finish, erase_owned, job_req_valid, job_stop,
            job_stop_slots, replay_start_q, replay_cut, redecode_running, redecode_result,
            erase_start} === 1'bx) begin
        if (unknown_control < REPORT_ERRORS)
          $display(
              "clock %0d: unknown control output (offer %b, req_valid %b, finish %b)",
              checked_clocks,
              offer,
              job_req_valid,
              finish
          );
        unknown_control = unknown_control + 1;
      end
    end
  end

  // Report a value that differs from the expected one
  task automatic expect_value(input string name, input logic [31:0] value,
                              input logic [31:0] expected);
    if (value !== expected) begin
      if (errors < REPORT_ERRORS)
        $display("clock %0d: %0s is %0h, expected %0h", checked_clocks, name, value, expected);
      errors = errors + 1;
    end
  endtask

  // Drive every input but the clock and reset to one value
  task automatic drive_inputs(input logic value);
    chan_rst = value;
    {grant, free_llr_any, free_llr, sector_busy} = {7{value}};
    sector_state = {$bits(sector_state) {value}};
    stop_before = {$bits(stop_before) {value}};
    sector_left = {$bits(sector_left) {value}};
    sector_need = {$bits(sector_need) {value}};
    {sector_expired, sector_full, sector_recorded, sector_discard} = {12{value}};
    sector_order = {$bits(sector_order) {value}};
    {sector_has_out, sector_out, sector_second, sector_has_ap} = {12{value}};
    sector_ctx = {$bits(sector_ctx) {value}};
    sector_iters = {$bits(sector_iters) {value}};
    sector_corrected = {$bits(sector_corrected) {value}};
    {sector_clean, sector_ap_clean, ap_busy, out_busy} = {10{value}};
    {job_req_ready, job_done_valid} = {2{value}};
    job_done = {DONE_W{value}};
    {alloc_req, retained_valid, redecode_accepted, redecode_abandon, redecode_push} = {5{value}};
    {retain_release, replay_reader_busy, erase_busy, erase_slot, erase_done} = {6{value}};
  endtask

  initial begin
    checked_clocks = -1;
    unknown_control = 0;
    errors = 0;
    offers = 0;

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n = 1'b0;
    drive_inputs(1'bx);
    repeat (RESET_CYCLES) @(negedge clk);

    // Release reset with an empty slot table and a decoder that takes jobs
    rst_n = 1'b1;
    drive_inputs(1'b0);
    free_llr_any = 1'b1;
    sector_left = {LLR_SLOTS{16'h3000}};
    job_req_ready = 1'b1;
    checked_clocks = 0;
    $display("gls: reset released");
    repeat (IDLE_CLOCKS) begin
      @(negedge clk);
      if (job_req_valid !== 1'b0) offers = offers + 1;
    end
    expect_value("jobs offered with no sector", offers, 0);

    // Fill slot 1 with a recorded clean sector and wait for its job
    sector_busy[1] = 1'b1;
    sector_full[1] = 1'b1;
    sector_recorded[1] = 1'b1;
    sector_clean[1] = 1'b1;
    sector_state[1] = SECTOR_WAIT;
    waited = 0;
    while (job_req_valid !== 1'b1 && waited < TIMEOUT) begin
      @(negedge clk);
      waited = waited + 1;
    end
    expect_value("job_req_valid", 32'(job_req_valid), 1);
    expect_value("job slot", 32'(job_req[JOB_SLOT_LOW+:2]), 1);
    expect_value("offer_slot", 32'(offer_slot), 1);
    $display("gls: job offered %0d clocks after the sector was ready", waited);

    // Take the job and mark the sector running, as the slot table does
    @(negedge clk);
    expect_value("job_req_valid after taken", 32'(job_req_valid), 0);
    sector_state[1] = SECTOR_RUNNING;
    repeat (IDLE_CLOCKS) @(negedge clk);
    expect_value("job_req_valid while running", 32'(job_req_valid), 0);

    $display("gls: %0d clocks checked, %0d unknown control clocks, %0d value errors",
             checked_clocks, unknown_control, errors);
    if (unknown_control == 0 && errors == 0 && checked_clocks > 2 * IDLE_CLOCKS)
      $display("GLS PASSED");
    else $display("GLS FAILED");
    $finish;
  end

endmodule
