// Modulation code gate-level testbench

`timescale 1ns / 10ps

module crz_gls_mod_tb;

  // Pick the block with GLS_MOD_ENCODER or GLS_MOD_DECODER. With neither, out_valid floats and
  // the first check fails.
`ifdef GLS_MOD_ENCODER
  localparam integer IN_W = 16;
  localparam integer OUT_W = 17;
`else
  localparam integer IN_W = 17;
  localparam integer OUT_W = 16;
`endif
  localparam integer MAX_VECTORS = 1 << 17;
  localparam integer RESET_CYCLES = 4;
  localparam integer PIPE_DEPTH = 17;
  localparam integer QUEUE_SIZE = 64;

`include "crz_gls_common.svh"

  reg                 rst_n;
  reg                 in_valid;
  reg     [ IN_W-1:0] in_data;
  wire                out_valid;
  wire    [OUT_W-1:0] out_data;

  reg     [ IN_W-1:0] stimulus        [MAX_VECTORS];
  reg     [OUT_W-1:0] expected        [MAX_VECTORS];
  integer             vector_count;

  reg     [ IN_W-1:0] sent_input      [ QUEUE_SIZE];
  reg     [OUT_W-1:0] sent_expected   [ QUEUE_SIZE];
  integer             queue_head;
  integer             queue_tail;

  integer             checked_clocks;
  integer             unknown_control;
  integer             mismatches;
  integer             spurious;
  integer             sent;
  integer             received;
  integer             seed;
  integer             gap_percent;

`ifdef GLS_MOD_ENCODER
  crz_mod_encoder u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_word  (in_data),
      .out_valid(out_valid),
      .out_code (out_data)
  );
`elsif GLS_MOD_DECODER
  crz_mod_decoder u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_code  (in_data),
      .out_valid(out_valid),
      .out_word (out_data)
  );
`endif

  // Check the outputs once they have settled
  task check_outputs;
    begin
      checked_clocks = checked_clocks + 1;
      if (out_valid !== 1'b0 && out_valid !== 1'b1) begin
        note_error(unknown_control, $sformatf("clock %0d: out_valid is %b", checked_clocks,
                                              out_valid));
      end else if (out_valid) begin
        if (queue_head == queue_tail) begin
          note_error(spurious, $sformatf("clock %0d: out_valid with nothing in flight",
                                         checked_clocks));
        end else begin
          if (out_data !== sent_expected[queue_head%QUEUE_SIZE])
            note_error(mismatches, $sformatf("clock %0d: input %h expected %h got %h",
                                             checked_clocks, sent_input[queue_head%QUEUE_SIZE],
                                             sent_expected[queue_head%QUEUE_SIZE], out_data));
          queue_head = queue_head + 1;
          received   = received + 1;
        end
      end
    end
  endtask

  // Drive one vector or one idle clock
  task drive_next(input integer index, output integer taken);
    begin
      if ({$random(seed)} % 100 < gap_percent) begin
        in_valid = 1'b0;
        in_data  = $random(seed);
        taken    = 0;
      end else begin
        in_valid = 1'b1;
        in_data = stimulus[index];
        sent_input[queue_tail%QUEUE_SIZE] = stimulus[index];
        sent_expected[queue_tail%QUEUE_SIZE] = expected[index];
        queue_tail = queue_tail + 1;
        sent = sent + 1;
        taken = 1;
      end
    end
  endtask

  initial begin
    integer file;
    integer fields;
    integer index;
    integer taken;
    integer passed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;

    checked_clocks = 0;
    unknown_control = 0;
    mismatches = 0;
    spurious = 0;
    sent = 0;
    received = 0;
    queue_head = 0;
    queue_tail = 0;

    // Read the model vectors
    open_vectors(file);
    vector_count = 0;
    fields = $fscanf(file, "%h %h\n", stimulus[0], expected[0]);
    while (fields == 2 && vector_count < MAX_VECTORS) begin
      vector_count = vector_count + 1;
      if (vector_count < MAX_VECTORS)
        fields = $fscanf(file, "%h %h\n", stimulus[vector_count], expected[vector_count]);
    end
    close_vectors(file, vector_count, fields, 2);
    $display("gls: %0d vectors, seed %0d, %0d%% idle clocks", vector_count, seed, gap_percent);

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n    = 1'b0;
    in_valid = 1'bx;
    in_data  = {IN_W{1'bx}};
    repeat (RESET_CYCLES) @(negedge clk);
    check_outputs;
    rst_n    = 1'b1;
    in_valid = 1'b0;
    in_data  = {IN_W{1'b0}};
    $display("gls: reset released");

    // Send every vector with random idle clocks
    index = 0;
    while (index < vector_count) begin
      @(negedge clk);
      check_outputs;
      drive_next(index, taken);
      index = index + taken;
      if (taken && index % 16384 == 0) $display("gls: %0d vectors sent", index);
    end

    // Drain the pipeline and keep checking the idle outputs
    @(negedge clk);
    check_outputs;
    in_valid = 1'b0;
    in_data  = {IN_W{1'b0}};
    repeat (2 * PIPE_DEPTH + 4) begin
      @(negedge clk);
      check_outputs;
    end

    passed = vector_count == 1 << IN_W && unknown_control == 0 && mismatches == 0 && spurious == 0 &&
        sent == vector_count && received == sent;
    $display("gls: %0d clocks checked, %0d of %0d input words sent, %0d received", checked_clocks,
             sent, 1 << IN_W, received);
    $display("gls: %0d unknown out_valid, %0d mismatches, %0d spurious out_valid", unknown_control,
             mismatches, spurious);
    finish_run(passed);
  end

endmodule
