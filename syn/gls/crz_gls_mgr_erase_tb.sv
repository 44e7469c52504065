// Erase engine gate-level testbench

`timescale 1ns / 10ps

module crz_gls_mgr_erase_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CLOCKS = 16;
  localparam integer REPORT_ERRORS = 10;
  localparam integer PASSES = 40;

  // Code and buffer sizes, which the netlist ports carry as plain vectors
  localparam integer Z = 256;
  localparam integer LLR_W = 6;
  localparam integer COLS = 152;
  localparam integer INFO_COLS = 137;
  localparam integer COL_W = 8;
  localparam integer LLR_SLOTS = 3;
  localparam integer RANGES = 16;
  localparam integer RANGE_W = 32;

  // Data field and erasure guard of the sector manager page
  localparam integer DATA_BITS = 38690;
  localparam integer GUARD = 8;

  logic                                clk;
  logic                                rst_n;
  logic                                clear;
  logic                                start;
  logic   [          1:0]              start_slot;
  logic                                start_ap;
  logic   [          4:0]              start_count;
  logic   [   RANGES-1:0][RANGE_W-1:0] start_ranges;
  logic                                busy;
  logic   [          1:0]              slot;
  logic                                ap;
  logic                                done;
  logic                                mem_en;
  logic                                mem_we;
  logic   [LLR_SLOTS-1:0]              llr_info_sel;
  logic   [LLR_SLOTS-1:0]              llr_parity_sel;
  logic   [    COL_W-1:0]              mem_col;
  logic   [  Z*LLR_W-1:0]              mem_wdata;
  logic   [  Z*LLR_W-1:0]              mem_rdata;

  // Reference slot contents and the erased codeword bits of one pass
  logic   [  Z*LLR_W-1:0]              memory          [  COLS];
  logic   [  Z*LLR_W-1:0]              original        [  COLS];
  logic                                erased          [COLS*Z];

  integer                              checked_clocks;
  integer                              unknown_control;
  integer                              errors;
  integer                              seed;
  integer                              columns_written;
  integer                              select_errors;
  integer                              clocks;
  integer                              total_ranges;
  integer                              total_erased;
  integer                              range_count;
  integer                              range_first     [RANGES];
  integer                              range_last      [RANGES];

  crz_mgr_erase_syn u_dut (.*);

  initial clk = 1'b0;
  always #1.1765 clk = !clk;

  // Check the control outputs at every falling edge after reset
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      checked_clocks = checked_clocks + 1;
      if (^{busy, done, mem_en, mem_we, llr_info_sel, llr_parity_sel} === 1'bx) begin
        if (unknown_control < REPORT_ERRORS)
          $display(
              "clock %0d: unknown control output (busy %b, done %b, mem_en %b, mem_we %b)",
              checked_clocks,
              busy,
              done,
              mem_en,
              mem_we
          );
        unknown_control = unknown_control + 1;
      end
    end
  end

  // Serve the slot as the LLR buffer does, with the read word one clock after its read
  always @(negedge clk) begin
    if (checked_clocks >= 0 && mem_en === 1'b1) begin
      if (mem_col >= COLS) begin
        if (errors < REPORT_ERRORS)
          $display("clock %0d: column %0d out of range", checked_clocks, mem_col);
        errors = errors + 1;
      end else if (mem_we === 1'b1) begin
        memory[mem_col] = mem_wdata;
        columns_written = columns_written + 1;
      end else begin
        mem_rdata = memory[mem_col];
      end
      if (!ap && (mem_col < INFO_COLS ? llr_info_sel : llr_parity_sel) !== (3'b001 << slot) ||
          !ap && (mem_col < INFO_COLS ? llr_parity_sel : llr_info_sel) !== 3'b000 ||
          ap && {llr_info_sel, llr_parity_sel} !== 6'b0)
        select_errors = select_errors + 1;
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

  // Draw sorted, disjoint ranges, sometimes at the ends of the data field
  task automatic make_ranges();
    integer position;
    range_count = ($urandom % 4 == 0) ? 0 : 1 + $urandom % RANGES;
    position = ($urandom % 4 == 0) ? 0 : $urandom % 2000;
    for (int i = 0; i < RANGES; i++) begin
      range_first[i] = 0;
      range_last[i]  = 0;
    end
    for (int i = 0; i < range_count; i++) begin
      if (position >= DATA_BITS) begin
        range_count = i;
        break;
      end
      range_first[i] = position;
      range_last[i]  = position + $urandom % ((i == range_count - 1) ? 3000 : 160);
      if (i == range_count - 1 && $urandom % 4 == 0) range_last[i] = DATA_BITS - 1;
      if (range_last[i] >= DATA_BITS) range_last[i] = DATA_BITS - 1;
      position = range_last[i] + 2 + $urandom % 2400;
    end
  endtask

  // Run one pass on a slot filled with nonzero LLRs and compare every LLR afterwards
  task automatic run_pass(input integer pass);
    integer first, last, timeout, wrong, bit_index;
    logic [1:0] pass_slot;
    logic pass_ap;
    pass_slot = 2'($urandom % LLR_SLOTS);
    pass_ap   = ($urandom % 4 == 0);
    make_ranges();
    for (int c = 0; c < COLS; c++) begin
      for (int l = 0; l < Z; l++) memory[c][LLR_W*l+:LLR_W] = LLR_W'(1 + $urandom % 62);
      original[c] = memory[c];
    end
    for (int i = 0; i < COLS * Z; i++) erased[i] = 1'b0;
    for (int i = 0; i < range_count; i++) begin
      first = (range_first[i] < GUARD) ? 0 : range_first[i] - GUARD;
      last  = (range_last[i] + GUARD > DATA_BITS - 1) ? DATA_BITS - 1 : range_last[i] + GUARD;
      for (int d = first; d <= last; d++) erased[codeword_bit(d)] = 1'b1;
    end

    start = 1'b1;
    start_slot = pass_slot;
    start_ap = pass_ap;
    start_count = 5'(range_count);
    for (int i = 0; i < RANGES; i++) begin
      start_ranges[i] = {16'(range_first[i]), 16'(range_last[i])};
    end
    @(negedge clk);
    start = 1'b0;
    columns_written = 0;
    clocks = 1;
    timeout = 9 * RANGES + 3 * COLS + 16;
    while (done !== 1'b1 && clocks < timeout) begin
      @(negedge clk);
      clocks = clocks + 1;
    end
    if (done !== 1'b1) begin
      $display("pass %0d: no done in %0d clocks", pass, timeout);
      errors = errors + 1;
    end
    if (clocks > 9 * range_count + 3 * columns_written + 2) begin
      $display("pass %0d: %0d clocks for %0d ranges and %0d columns", pass, clocks, range_count,
               columns_written);
      errors = errors + 1;
    end

    wrong = 0;
    for (int c = 0; c < COLS; c++) begin
      for (int l = 0; l < Z; l++) begin
        bit_index = Z * c + l;
        if (memory[c][LLR_W*l+:LLR_W] !== (erased[bit_index] ? 6'd0 : original[c][LLR_W*l+:LLR_W])) begin
          if (wrong < 3)
            $display(
                "pass %0d: codeword bit %0d is %0d, expected %0d",
                pass,
                bit_index,
                memory[c][LLR_W*l+:LLR_W],
                erased[bit_index] ? 0 : original[c][LLR_W*l+:LLR_W]
            );
          wrong = wrong + 1;
        end
        if (erased[bit_index]) total_erased = total_erased + 1;
      end
    end
    if (wrong != 0) errors = errors + 1;
    total_ranges = total_ranges + range_count;
    repeat (2) @(negedge clk);
  endtask

  initial begin
    checked_clocks = -1;
    unknown_control = 0;
    errors = 0;
    select_errors = 0;
    total_ranges = 0;
    total_erased = 0;
    columns_written = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n = 1'b0;
    {clear, start, start_slot, start_ap, start_count} = 'x;
    start_ranges = 'x;
    mem_rdata = 'x;
    repeat (RESET_CYCLES) @(negedge clk);

    // Release reset with idle inputs
    rst_n = 1'b1;
    {clear, start, start_slot, start_ap, start_count} = 0;
    start_ranges = 0;
    checked_clocks = 0;
    $display("gls: reset released");
    repeat (IDLE_CLOCKS) @(negedge clk);
    if (busy !== 1'b0 || mem_en !== 1'b0) begin
      $display("gls: engine not idle after reset");
      errors = errors + 1;
    end

    for (int p = 0; p < PASSES; p++) run_pass(p);
    $display("gls: %0d passes, %0d ranges, %0d codeword bits erased", PASSES, total_ranges,
             total_erased);

    $display("gls: %0d clocks checked, %0d unknown control clocks, %0d select errors, %0d errors",
             checked_clocks, unknown_control, select_errors, errors);
    if (unknown_control == 0 && errors == 0 && select_errors == 0 && total_ranges > PASSES)
      $display("GLS PASSED");
    else $display("GLS FAILED");
    $finish;
  end

endmodule
