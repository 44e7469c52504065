// Slot table gate-level testbench

`timescale 1ns / 10ps

module crz_gls_mgr_slots_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CLOCKS = 64;
  localparam integer REPORT_ERRORS = 10;

  // Widths of the package types, which the netlist ports carry as plain vectors
  localparam integer LLR_SLOTS = 3;
  localparam integer APRIORI_SLOTS = 2;
  localparam integer OUTPUT_SLOTS = 2;
  localparam integer ERASE_RANGES = 16;
  localparam integer LANES = 8;
  localparam integer EQ_W = 8;
  localparam integer LLR_W = 6;
  localparam integer TIME_W = 16;
  localparam integer MARGIN_W = 18;
  localparam integer ORDER_W = 8;
  localparam integer ITER_W = 6;
  localparam integer DESC_W = 4;
  localparam integer SEQ_W = 16;
  localparam integer ZONE_W = 4;
  localparam integer STATE_W = 3;
  localparam integer RESULT_W = 4;
  localparam integer RANGE_W = 32;
  localparam integer CTX_W = 319;

  // Deadline of the 8-lane build less the stop margin of 600 clocks
  localparam integer STOP_AFTER = 14600 - 600;

  `include "crz_gls_mgr_table_nets.svh"

  logic                                                      fmt_alloc_req;
  logic                                                      fmt_alloc_ack;
  logic                                                      fmt_alloc_ok;
  logic   [              1:0]                                fmt_alloc_llr_slot;
  logic                                                      fmt_rec_valid;
  logic   [        SEQ_W-1:0]                                fmt_rec_seq;
  logic   [       ZONE_W-1:0]                                fmt_rec_zone;
  logic   [     RESULT_W-1:0]                                fmt_rec_result;
  logic                                                      fmt_rec_captured;
  logic                                                      fmt_rec_has_data;
  logic   [             13:0]                                fmt_rec_erased_bits;
  logic   [              4:0]                                fmt_rec_range_count;
  logic   [ ERASE_RANGES-1:0][     RANGE_W-1:0]              fmt_rec_ranges;
  logic                                                      frame_valid;
  logic                                                      frame_ready;
  logic                                                      frame_first;
  logic                                                      frame_last;
  logic   [        LANES-1:0][        EQ_W-1:0]              frame_y;
  logic   [        LANES-1:0]                                frame_erase;
  logic   [        LANES-1:0][       LLR_W-1:0]              frame_apriori;
  logic   [              1:0]                                frame_llr_slot;
  logic   [        CTX_W-1:0]                                frame_ctx;
  logic                                                      free_valid;
  logic                                                      free_slot;
  logic   [              1:0]                                fill_done;
  logic   [              1:0][             1:0]              fill_slot;
  logic   [       DESC_W-1:0]                                desc_push_index;
  logic                                                      rec_dropped;
  logic                                                      retained_valid;
  logic   [              1:0]                                retained_sample;
  logic   [             13:0]                                retained_erased;
  logic   [              4:0]                                retained_range_count;
  logic   [ ERASE_RANGES-1:0][     RANGE_W-1:0]              retained_ranges;
  logic   [        CTX_W-1:0]                                redecode_ctx;
  logic   [       ITER_W-1:0]                                done_iters;
  logic   [             15:0]                                done_corrected;
  logic                                                      redecode_abandon;
  logic                                                      erase_done;
  logic   [              1:0]                                erase_slot;
  logic                                                      erase_ap;
  logic                                                      redecode_drop;
  logic                                                      redecode_drop_slot;
  logic   [    LLR_SLOTS-1:0][             1:0]              sector_sample;
  logic   [    LLR_SLOTS-1:0][      DESC_W-1:0]              sector_desc;
  logic   [    LLR_SLOTS-1:0][            13:0]              sector_erased;
  logic   [    LLR_SLOTS-1:0]                                sector_ap;
  logic   [    LLR_SLOTS-1:0][ERASE_RANGES-1:0][RANGE_W-1:0] sector_ranges;
  logic   [    LLR_SLOTS-1:0][             4:0]              sector_range_count;
  logic   [              1:0]                                replay_sample;
  logic   [              1:0]                                capture_count;

  integer                                                    checked_clocks;
  integer                                                    unknown_control;
  integer                                                    errors;
  integer                                                    grants;

  crz_mgr_slots_syn u_dut (.*);

  initial clk = 1'b0;
  always #1.1765 clk = !clk;

  // Check the control outputs at every falling edge after reset
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      checked_clocks = checked_clocks + 1;
      if (^{grant, free_llr_any, free_llr, sector_busy, sector_state, stop_before, sector_expired,
            sector_full, sector_recorded, sector_discard, sector_has_out, sector_out,
            sector_second, sector_has_ap, ap_busy, out_busy, fmt_alloc_ack, fmt_alloc_ok,
            capture_count} === 1'bx) begin
        if (unknown_control < REPORT_ERRORS)
          $display(
              "clock %0d: unknown control output (grant %b, busy %b, state %b, ok %b)",
              checked_clocks,
              grant,
              sector_busy,
              sector_state,
              fmt_alloc_ok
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
    {offer, pick, first_ext, out_free, ap_free, taken, offer_slot} = {9{value}};
    {done_final, done_replay, done_redecode, done_slot, replay_start, replay_pick} = {9{value}};
    {redecode_start, redecode_stop, redecode_slot, redecode_cancel, is_redecode} = {8{value}};
    {finish, finish_slot, erase_owned} = {6{value}};
    fmt_alloc_req = value;
    {fmt_rec_valid, fmt_rec_seq, fmt_rec_zone, fmt_rec_captured, fmt_rec_has_data} = {23{value}};
    fmt_rec_result = {RESULT_W{value}};
    {fmt_rec_erased_bits, fmt_rec_range_count} = {19{value}};
    fmt_rec_ranges = {$bits(fmt_rec_ranges) {value}};
    {frame_valid, frame_ready, frame_first, frame_last, frame_llr_slot} = {6{value}};
    frame_y = {$bits(frame_y) {value}};
    frame_erase = {$bits(frame_erase) {value}};
    frame_apriori = {$bits(frame_apriori) {value}};
    frame_ctx = {$bits(frame_ctx) {value}};
    {free_valid, free_slot, fill_done, fill_slot, desc_push_index, rec_dropped} = {14{value}};
    {retained_valid, retained_sample, retained_erased, retained_range_count} = {22{value}};
    retained_ranges = {$bits(retained_ranges) {value}};
    redecode_ctx = {$bits(redecode_ctx) {value}};
    {done_iters, done_corrected, redecode_abandon} = {23{value}};
    {erase_done, erase_slot, erase_ap, redecode_drop, redecode_drop_slot} = {6{value}};
  endtask

  initial begin
    checked_clocks = -1;
    unknown_control = 0;
    errors = 0;
    grants = 0;

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n = 1'b0;
    drive_inputs(1'bx);
    repeat (RESET_CYCLES) @(negedge clk);

    // Release reset with idle inputs
    rst_n = 1'b1;
    drive_inputs(1'b0);
    checked_clocks = 0;
    $display("gls: reset released");
    repeat (IDLE_CLOCKS) @(negedge clk);
    expect_value("sector_busy", 32'(sector_busy), 0);
    expect_value("free_llr_any", 32'(free_llr_any), 1);

    // Request slots until every LLR slot is taken, lowest free slot first
    for (int s = 0; s <= int'(LLR_SLOTS); s++) begin
      fmt_alloc_req = 1'b1;
      @(negedge clk);
      fmt_alloc_req = 1'b0;
      expect_value("fmt_alloc_ack", 32'(fmt_alloc_ack), 1);
      expect_value("fmt_alloc_ok", 32'(fmt_alloc_ok), (s < int'(LLR_SLOTS)) ? 1 : 0);
      if (s < int'(LLR_SLOTS)) begin
        expect_value("fmt_alloc_llr_slot", 32'(fmt_alloc_llr_slot), s);
        expect_value("sector_left", 32'(sector_left[s]), STOP_AFTER - 1);
        expect_value("sector_order", 32'(sector_order[s]), s);
        if (fmt_alloc_ok === 1'b1) grants = grants + 1;
      end
      @(negedge clk);
    end
    expect_value("sector_busy", 32'(sector_busy), (1 << LLR_SLOTS) - 1);
    expect_value("free_llr_any", 32'(free_llr_any), 0);

    // Count the clocks left before the first stop time
    repeat (IDLE_CLOCKS) @(negedge clk);
    expect_value("sector_left", 32'(sector_left[0]),
                 STOP_AFTER - 1 - 2 * (LLR_SLOTS + 1) - IDLE_CLOCKS + 1);
    expect_value("stop_before", 32'(stop_before[0]), 6);
    $display("gls: %0d slots granted", grants);

    // Clear the table with a channel reset
    chan_rst = 1'b1;
    @(negedge clk);
    chan_rst = 1'b0;
    repeat (IDLE_CLOCKS) @(negedge clk);
    expect_value("sector_busy", 32'(sector_busy), 0);

    $display("gls: %0d clocks checked, %0d unknown control clocks, %0d value errors",
             checked_clocks, unknown_control, errors);
    if (unknown_control == 0 && errors == 0 && grants == LLR_SLOTS &&
        checked_clocks > 2 * IDLE_CLOCKS)
      $display("GLS PASSED");
    else $display("GLS FAILED");
    $finish;
  end

endmodule
