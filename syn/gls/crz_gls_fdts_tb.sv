// FDTS gate-level testbench

`timescale 1ns / 10ps

module crz_gls_fdts_tb;

`ifdef GLS_LANES
  localparam integer LANES = `GLS_LANES;
`else
  localparam integer LANES = 8;
`endif
  localparam integer EQ_W = 8;
  localparam integer TAG_W = 9;
  localparam integer TARGET_W = 24;
  localparam integer MAX_CLOCKS = 16384;

`include "crz_gls_common.svh"

  reg                      rst_n;
  reg                      chan_rst;
  reg     [  TARGET_W-1:0] target;
  reg                      eq_valid;
  reg     [LANES*EQ_W-1:0] eq_data;
  reg     [     LANES-1:0] eq_erase;
  reg     [     TAG_W-1:0] eq_tag;
  wire                     dec_valid;
  wire    [     LANES-1:0] dec_x;
  wire    [LANES*EQ_W-1:0] dec_y;
  wire    [     LANES-1:0] dec_erase;
  wire    [     TAG_W-1:0] dec_tag;
  wire                     dec_restart;

  reg                      in_rst_n        [MAX_CLOCKS];
  reg                      in_chan_rst     [MAX_CLOCKS];
  reg                      in_valid        [MAX_CLOCKS];
  reg     [     TAG_W-1:0] in_tag          [MAX_CLOCKS];
  reg     [  TARGET_W-1:0] in_target       [MAX_CLOCKS];
  reg     [          63:0] in_data         [MAX_CLOCKS];
  reg     [           7:0] in_erase        [MAX_CLOCKS];
  reg                      expect_valid    [MAX_CLOCKS];
  reg     [           7:0] expect_x        [MAX_CLOCKS];
  reg     [          63:0] expect_y        [MAX_CLOCKS];
  reg     [           7:0] expect_erase    [MAX_CLOCKS];
  reg     [     TAG_W-1:0] expect_tag      [MAX_CLOCKS];
  reg                      expect_restart  [MAX_CLOCKS];
  integer                  clock_count;

  integer                  checked_clocks;
  integer                  compared;
  integer                  unknown_control;
  integer                  valid_errors;
  integer                  decision_errors;
  integer                  copy_errors;
  integer                  idle_errors;

  crz_fdts_syn u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .chan_rst   (chan_rst),
      .target     (target),
      .eq_valid   (eq_valid),
      .eq_data    (eq_data),
      .eq_erase   (eq_erase),
      .eq_tag     (eq_tag),
      .dec_valid  (dec_valid),
      .dec_x      (dec_x),
      .dec_y      (dec_y),
      .dec_erase  (dec_erase),
      .dec_tag    (dec_tag),
      .dec_restart(dec_restart)
  );

  // Check the outputs of one clock against the model
  task check_outputs(input integer index);
    begin
      checked_clocks = checked_clocks + 1;
      if (^{dec_valid, dec_x, dec_restart} === 1'bx) begin
        note_error(unknown_control, $sformatf("clock %0d: dec_valid %b, dec_x %b, dec_restart %b",
                                              index, dec_valid, dec_x, dec_restart));
      end else if (dec_valid !== expect_valid[index]) begin
        note_error(valid_errors, $sformatf("clock %0d: dec_valid %b, expected %b", index,
                                           dec_valid, expect_valid[index]));
      end else if (dec_valid) begin
        compared = compared + 1;
        if (dec_x !== expect_x[index][LANES-1:0] || dec_restart !== expect_restart[index])
          note_error(decision_errors, $sformatf("clock %0d: dec_x %b restart %b, expected %b %b",
                                                index, dec_x, dec_restart,
                                                expect_x[index][LANES-1:0],
                                                expect_restart[index]));
        if (dec_y !== expect_y[index][LANES*EQ_W-1:0] ||
            dec_erase !== expect_erase[index][LANES-1:0] || dec_tag !== expect_tag[index])
          note_error(copy_errors, $sformatf("clock %0d: sample, erasure or tag copy differs",
                                            index));
      end else if (dec_x !== {LANES{1'b0}} || dec_restart !== 1'b0) begin
        note_error(idle_errors, $sformatf("clock %0d: dec_x %b restart %b while dec_valid is low",
                                          index, dec_x, dec_restart));
      end
    end
  endtask

  // Drive one clock of the vector file. Every input but rst_n is unknown during reset.
  task drive_inputs(input integer index);
    begin
      rst_n = in_rst_n[index];
      if (!in_rst_n[index]) begin
        chan_rst = 1'bx;
        target   = {TARGET_W{1'bx}};
        eq_valid = 1'bx;
        eq_data  = {LANES * EQ_W{1'bx}};
        eq_erase = {LANES{1'bx}};
        eq_tag   = {TAG_W{1'bx}};
      end else begin
        chan_rst = in_chan_rst[index];
        target   = in_target[index];
        eq_valid = in_valid[index];
        eq_data  = in_data[index][LANES*EQ_W-1:0];
        eq_erase = in_erase[index][LANES-1:0];
        eq_tag   = in_tag[index];
      end
    end
  endtask

  initial begin
    integer file;
    integer fields;
    integer index;
    integer passed;

    checked_clocks = 0;
    compared = 0;
    unknown_control = 0;
    valid_errors = 0;
    decision_errors = 0;
    copy_errors = 0;
    idle_errors = 0;

    // Read the model vectors
    open_vectors(file);
    clock_count = 0;
    fields = 13;
    while (fields == 13 && clock_count < MAX_CLOCKS) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          in_rst_n[clock_count],
          in_chan_rst[clock_count],
          in_valid[clock_count],
          in_tag[clock_count],
          in_target[clock_count],
          in_data[clock_count],
          in_erase[clock_count],
          expect_valid[clock_count],
          expect_x[clock_count],
          expect_y[clock_count],
          expect_erase[clock_count],
          expect_tag[clock_count],
          expect_restart[clock_count]
      );
      if (fields == 13) clock_count = clock_count + 1;
    end
    close_vectors(file, clock_count, fields, 13);
    $display("gls: %0d lanes, %0d clocks of vectors", LANES, clock_count);

    // Check every clock after the first reset edge, then drive the next one
    for (index = 0; index < clock_count; index = index + 1) begin
      @(negedge clk);
      if (index > 0) check_outputs(index);
      drive_inputs(index);
      if (index > 0 && index % 2000 == 0)
        $display("gls: %0d clocks, %0d valid clocks compared", index, compared);
    end
    @(negedge clk);

    passed = clock_count > 1000 && compared > 1000 && unknown_control == 0 && valid_errors == 0 &&
        decision_errors == 0 && copy_errors == 0 && idle_errors == 0;
    $display("gls: %0d clocks checked, %0d valid clocks compared", checked_clocks, compared);
    $display("gls: %0d unknown controls, %0d dec_valid, %0d decision, %0d copy, %0d idle errors",
             unknown_control, valid_errors, decision_errors, copy_errors, idle_errors);
    finish_run(passed);
  end

endmodule
