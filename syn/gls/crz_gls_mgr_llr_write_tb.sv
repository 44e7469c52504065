// Channel LLR writer gate-level testbench

`timescale 1ns / 10ps

module crz_gls_mgr_llr_write_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CLOCKS = 16;
  localparam integer REPORT_ERRORS = 10;
  localparam integer FILL_TIMEOUT = 64;
  localparam integer FRAMES = 3;

  // Code and lane sizes, which the netlist ports carry as plain vectors
  localparam integer LANES = 8;
  localparam integer Z = 256;
  localparam integer LLR_W = 6;
  localparam integer COLS = 152;
  localparam integer INFO_COLS = 137;
  localparam integer DATA_BITS = 38690;
  localparam integer DATA_WORDS = (DATA_BITS + LANES - 1) / LANES;
  localparam integer SHORTEN = 222;
  localparam [LLR_W-1:0] KNOWN_ZERO = 6'd31;

  logic                     clk;
  logic                     rst_n;
  logic                     clear;
  logic                     llr_valid;
  logic                     llr_first;
  logic                     llr_last;
  logic   [LANES*LLR_W-1:0] llr_llr;
  logic   [            1:0] llr_llr_slot;
  logic                     info_we;
  logic   [            1:0] info_slot;
  logic   [            7:0] info_col;
  logic   [    Z*LLR_W-1:0] info_data;
  logic                     parity_we;
  logic   [            1:0] parity_slot;
  logic   [            3:0] parity_col;
  logic   [    Z*LLR_W-1:0] parity_data;
  logic                     done;
  logic   [            1:0] done_slot;

  // Reference LLRs in codeword order and the columns written for the current frame
  logic   [      LLR_W-1:0] expected        [   COLS*Z];
  logic   [      LLR_W-1:0] values          [DATA_BITS];
  logic   [    Z*LLR_W-1:0] written         [     COLS];
  integer                   writes          [     COLS];

  integer                   checked_clocks;
  integer                   unknown_control;
  integer                   errors;
  integer                   seed;
  integer                   frames_done;
  integer                   slot_errors;
  logic   [            1:0] frame_slot;

  crz_mgr_llr_write_syn u_dut (.*);

  initial clk = 1'b0;
  always #1.1765 clk = !clk;

  // Check the control outputs at every falling edge after reset
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      checked_clocks = checked_clocks + 1;
      if (^{info_we, parity_we, done} === 1'bx) begin
        if (unknown_control < REPORT_ERRORS)
          $display(
              "clock %0d: unknown control output (info_we %b, parity_we %b, done %b)",
              checked_clocks,
              info_we,
              parity_we,
              done
          );
        unknown_control = unknown_control + 1;
      end
    end
  end

  // Collect the column writes as the LLR buffer would store them
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      if (info_we === 1'b1) begin
        if (info_col >= INFO_COLS || info_slot !== frame_slot) slot_errors = slot_errors + 1;
        else begin
          written[info_col] = info_data;
          writes[info_col]  = writes[info_col] + 1;
        end
      end
      if (parity_we === 1'b1) begin
        if (parity_col >= COLS - INFO_COLS || parity_slot !== frame_slot)
          slot_errors = slot_errors + 1;
        else begin
          written[INFO_COLS+parity_col] = parity_data;
          writes[INFO_COLS+parity_col]  = writes[INFO_COLS+parity_col] + 1;
        end
      end
    end
  end

  // Codeword bit of data bit d
  function automatic integer codeword_bit(input integer d);
    integer b, o, s, r;
    if (d >= 38656) return 222 + 34816 + (d - 38656);
    b = d / 302;
    o = d % 302;
    s = o / 19;
    r = o % 19;
    if (r < 17) return 222 + 17 * (16 * b + s) + r;
    return 35072 + 2 * (15 * b + s) + r - 17;
  endfunction

  // Send one frame of random LLRs, then compare every column written once
  task automatic send_frame(input integer frame);
    integer waited, wrong;
    frame_slot = 2'(frame % 3);
    for (int d = 0; d < DATA_BITS; d++) begin
      values[d] = LLR_W'($urandom % 63 - 31);
      expected[codeword_bit(d)] = values[d];
    end
    for (int c = 0; c < SHORTEN; c++) expected[c] = KNOWN_ZERO;
    for (int c = 0; c < COLS; c++) writes[c] = 0;
    for (int k = 0; k < DATA_WORDS; k++) begin
      {llr_valid, llr_first, llr_last} = {1'b1, k == 0, k == DATA_WORDS - 1};
      for (int i = 0; i < LANES; i++) begin
        llr_llr[LLR_W*i+:LLR_W] = (k * LANES + i < DATA_BITS) ? values[k*LANES+i] : '0;
      end
      llr_llr_slot = frame_slot;
      @(negedge clk);
    end
    {llr_valid, llr_first, llr_last} = 0;
    waited = 0;
    while (done !== 1'b1 && waited < FILL_TIMEOUT) begin
      @(negedge clk);
      waited = waited + 1;
    end
    if (done !== 1'b1 || done_slot !== frame_slot) begin
      $display("frame %0d: no done for slot %0d within %0d clocks", frame, frame_slot,
               FILL_TIMEOUT);
      errors = errors + 1;
    end
    repeat (4) @(negedge clk);

    wrong = 0;
    for (int c = 0; c < COLS; c++) begin
      if (writes[c] != 1) begin
        $display("frame %0d: column %0d written %0d times", frame, c, writes[c]);
        wrong = wrong + 1;
      end else begin
        for (int l = 0; l < Z; l++) begin
          if (written[c][LLR_W*l+:LLR_W] !== expected[Z*c+l]) begin
            if (wrong < 3)
              $display(
                  "frame %0d: codeword bit %0d is %0d, expected %0d",
                  frame,
                  Z * c + l,
                  written[c][LLR_W*l+:LLR_W],
                  expected[Z*c+l]
              );
            wrong = wrong + 1;
          end
        end
      end
    end
    if (wrong != 0) errors = errors + 1;
    frames_done = frames_done + 1;
  endtask

  initial begin
    checked_clocks = -1;
    unknown_control = 0;
    errors = 0;
    slot_errors = 0;
    frames_done = 0;
    frame_slot = 2'd0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n = 1'b0;
    {clear, llr_valid, llr_first, llr_last, llr_llr, llr_llr_slot} = 'x;
    repeat (RESET_CYCLES) @(negedge clk);

    // Release reset with idle inputs
    rst_n = 1'b1;
    {clear, llr_valid, llr_first, llr_last, llr_llr, llr_llr_slot} = 0;
    checked_clocks = 0;
    $display("gls: reset released");
    repeat (IDLE_CLOCKS) @(negedge clk);

    for (int f = 0; f < FRAMES; f++) send_frame(f);
    $display("gls: %0d frames written and compared", frames_done);

    $display("gls: %0d clocks checked, %0d unknown control clocks, %0d slot errors, %0d errors",
             checked_clocks, unknown_control, slot_errors, errors);
    if (unknown_control == 0 && errors == 0 && slot_errors == 0 && frames_done == FRAMES)
      $display("GLS PASSED");
    else $display("GLS FAILED");
    $finish;
  end

endmodule
