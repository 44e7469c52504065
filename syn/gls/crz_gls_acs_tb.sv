// Soft-detector ACS gate-level testbench

`timescale 1ns / 10ps

module crz_gls_acs_tb;

  localparam integer STATES = 16;
  localparam integer PATHS = 64;
  localparam integer STEP_BM_W = 14;
  localparam integer PM_W = 16;
  localparam integer MAX_CLOCKS = 16384;

  `include "crz_gls_common.svh"

  reg                           rst_n;
  reg                           in_valid;
  reg                           in_start;
  reg     [PATHS*STEP_BM_W-1:0] in_bm;
  wire    [    STATES*PM_W-1:0] pm;
  wire    [       STATES*2-1:0] survivor;
  wire    [     PATHS*PM_W-1:0] cand;

  reg                           vec_rst_n        [MAX_CLOCKS];
  reg                           vec_valid        [MAX_CLOCKS];
  reg                           vec_start        [MAX_CLOCKS];
  reg     [PATHS*STEP_BM_W-1:0] vec_bm           [MAX_CLOCKS];
  reg                           expect_known     [MAX_CLOCKS];
  reg     [    STATES*PM_W-1:0] expect_pm        [MAX_CLOCKS];
  reg     [       STATES*2-1:0] expect_survivor  [MAX_CLOCKS];
  reg     [     PATHS*PM_W-1:0] expect_cand      [MAX_CLOCKS];
  integer                       clock_count;

  integer                       checked_clocks;
  integer                       compared;
  integer                       metric_errors;
  integer                       survivor_errors;
  integer                       candidate_errors;

  crz_sd_acs_syn u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_bm   (in_bm),
      .pm      (pm),
      .survivor(survivor),
      .cand    (cand)
  );

  // Compare the outputs of one clock with the model once the metrics are known
  task check_outputs(input integer index);
    begin
      checked_clocks = checked_clocks + 1;
      if (expect_known[index]) begin
        compared = compared + 1;
        if (pm !== expect_pm[index])
          note_error(metric_errors, $sformatf(
                     "clock %0d: pm %h, expected %h", index, pm, expect_pm[index]));
        if (survivor !== expect_survivor[index])
          note_error(survivor_errors, $sformatf(
                     "clock %0d: survivor %h, expected %h", index, survivor, expect_survivor[index]
                     ));
        if (cand !== expect_cand[index])
          note_error(candidate_errors, $sformatf(
                     "clock %0d: cand %h, expected %h", index, cand, expect_cand[index]));
      end
    end
  endtask

  // Drive one clock of the vectors. Every input but rst_n is unknown during reset.
  task drive_inputs(input integer index);
    begin
      rst_n = vec_rst_n[index];
      if (!vec_rst_n[index]) begin
        in_valid = 1'bx;
        in_start = 1'bx;
        in_bm    = {PATHS * STEP_BM_W{1'bx}};
      end else begin
        in_valid = vec_valid[index];
        in_start = vec_start[index];
        in_bm    = vec_bm[index];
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
    metric_errors = 0;
    survivor_errors = 0;
    candidate_errors = 0;

    // Read the model vectors
    open_vectors(file);
    clock_count = 0;
    fields = 8;
    while (fields == 8 && clock_count < MAX_CLOCKS) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h\n",
          vec_rst_n[clock_count],
          vec_valid[clock_count],
          vec_start[clock_count],
          vec_bm[clock_count],
          expect_known[clock_count],
          expect_pm[clock_count],
          expect_survivor[clock_count],
          expect_cand[clock_count]
      );
      if (fields == 8) clock_count = clock_count + 1;
    end
    close_vectors(file, clock_count, fields, 8);
    $display("gls: %0d clocks of vectors", clock_count);

    // Check every clock after the first, then drive the next one
    for (index = 0; index < clock_count; index = index + 1) begin
      @(negedge clk);
      if (index > 0) check_outputs(index);
      drive_inputs(index);
      if (index > 0 && index % 500 == 0)
        $display("gls: %0d clocks, %0d clocks compared", index, compared);
    end
    @(negedge clk);

    passed = clock_count > 1000 && compared > 1000 && metric_errors == 0 &&
        survivor_errors == 0 && candidate_errors == 0;
    $display("gls: %0d clocks checked, %0d clocks compared", checked_clocks, compared);
    $display("gls: %0d path metric, %0d survivor, %0d candidate errors", metric_errors,
             survivor_errors, candidate_errors);
    finish_run(passed);
  end

endmodule
