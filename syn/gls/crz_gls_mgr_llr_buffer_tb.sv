// Channel LLR buffer gate-level testbench

`timescale 1ns / 10ps

module crz_gls_mgr_llr_buffer_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CLOCKS = 16;
  localparam integer REPORT_ERRORS = 10;

  // Code and buffer sizes, which the netlist ports carry as plain vectors
  localparam integer Z = 256;
  localparam integer LLR_W = 6;
  localparam integer WORD_W = Z * LLR_W;
  localparam integer COLS = 152;
  localparam integer INFO_COLS = 137;
  localparam integer COL_W = 8;
`ifdef GLS_SLOTS
  localparam integer SLOTS = `GLS_SLOTS;
`else
  localparam integer SLOTS = 1;
`endif

  logic                  clk;
  logic                  rst_n;
  logic   [         1:0] write_info_we;
  logic   [         3:0] write_info_slot;
  logic   [        15:0] write_info_col;
  logic   [2*WORD_W-1:0] write_info_data;
  logic   [         1:0] write_parity_we;
  logic   [         3:0] write_parity_slot;
  logic   [         7:0] write_parity_col;
  logic   [2*WORD_W-1:0] write_parity_data;
  logic                  rd_en;
  logic   [         1:0] rd_slot;
  logic   [   COL_W-1:0] rd_col;
  logic   [  WORD_W-1:0] rd_data;
  logic                  erase_en;
  logic   [   SLOTS-1:0] erase_info_sel;
  logic   [   SLOTS-1:0] erase_parity_sel;
  logic                  erase_we;
  logic   [         1:0] erase_slot;
  logic   [   COL_W-1:0] erase_col;
  logic   [  WORD_W-1:0] erase_wdata;
  logic   [  WORD_W-1:0] erase_rdata;
  logic                  collision;

  // Reference columns of every slot
  logic   [  WORD_W-1:0] expected          [SLOTS][COLS];

  integer                checked_clocks;
  integer                unknown_control;
  integer                errors;
  integer                seed;
  integer                columns_checked;
  integer                collisions;

  crz_mgr_llr_buffer_syn u_dut (.*);

  initial clk = 1'b0;
  always #1.1765 clk = !clk;

  // Check the control outputs at every falling edge after reset
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      checked_clocks = checked_clocks + 1;
      if (collision === 1'bx) begin
        if (unknown_control < REPORT_ERRORS)
          $display("clock %0d: unknown collision output", checked_clocks);
        unknown_control = unknown_control + 1;
      end
      if (collision === 1'b1) collisions = collisions + 1;
    end
  end

  function automatic logic [WORD_W-1:0] random_word();
    logic [WORD_W-1:0] word;
    for (int w = 0; w < WORD_W / 32; w++) word[32*w+:32] = $urandom;
    return word;
  endfunction

  // Write every column of a slot, info columns on one writer port and parity on the other
  task automatic fill_slot(input integer slot, input integer info_port);
    for (int c = 0; c < INFO_COLS; c++) begin
      write_info_we = 2'b01 << info_port;
      write_info_slot = {2{2'(slot)}};
      write_info_col = {2{8'(c)}};
      expected[slot][c] = random_word();
      write_info_data = {2{expected[slot][c]}};
      write_parity_we = 2'b00;
      if (c < COLS - INFO_COLS) begin
        write_parity_we = 2'b10 >> info_port;
        write_parity_slot = {2{2'(slot)}};
        write_parity_col = {2{4'(c)}};
        expected[slot][INFO_COLS+c] = random_word();
        write_parity_data = {2{expected[slot][INFO_COLS+c]}};
      end
      @(negedge clk);
    end
    {write_info_we, write_parity_we} = '0;
    @(negedge clk);
  endtask

  // Read every column of one slot and compare it
  task automatic check_slot(input integer slot);
    integer wrong;
    wrong = 0;
    for (int c = 0; c <= COLS; c++) begin
      rd_en   = (c < COLS);
      rd_slot = 2'(slot);
      rd_col  = COL_W'(c);
      @(negedge clk);
      if (c >= 1) begin
        if (rd_data !== expected[slot][c-1]) begin
          if (wrong < 3) $display("slot %0d: column %0d differs", slot, c - 1);
          wrong = wrong + 1;
        end
        columns_checked = columns_checked + 1;
      end
    end
    rd_en = 1'b0;
    if (wrong != 0) errors = errors + 1;
  endtask

  // Rewrite one column through the erase port and read it back there
  task automatic erase_column(input integer slot, input integer col);
    logic [WORD_W-1:0] word;
    word = random_word();
    expected[slot][col] = word;
    erase_en = 1'b1;
    erase_we = 1'b1;
    erase_slot = 2'(slot);
    erase_col = COL_W'(col);
    erase_info_sel = (col < INFO_COLS) ? SLOTS'(1 << slot) : '0;
    erase_parity_sel = (col < INFO_COLS) ? '0 : SLOTS'(1 << slot);
    erase_wdata = word;
    @(negedge clk);
    erase_we = 1'b0;
    @(negedge clk);
    {erase_en, erase_info_sel, erase_parity_sel} = '0;
    @(negedge clk);
    if (erase_rdata !== word) begin
      $display("slot %0d: erase read of column %0d differs", slot, col);
      errors = errors + 1;
    end
  endtask

  initial begin
    checked_clocks = -1;
    unknown_control = 0;
    errors = 0;
    columns_checked = 0;
    collisions = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n = 1'b0;
    {write_info_we, write_info_slot, write_info_col} = 'x;
    write_info_data = 'x;
    {write_parity_we, write_parity_slot, write_parity_col} = 'x;
    write_parity_data = 'x;
    {rd_en, rd_slot, rd_col} = 'x;
    {erase_en, erase_info_sel, erase_parity_sel, erase_we, erase_slot, erase_col} = 'x;
    erase_wdata = 'x;
    repeat (RESET_CYCLES) @(negedge clk);

    // Release reset with idle inputs
    rst_n = 1'b1;
    {write_info_we, write_info_slot, write_info_col} = 0;
    write_info_data = 0;
    {write_parity_we, write_parity_slot, write_parity_col} = 0;
    write_parity_data = 0;
    {rd_en, rd_slot, rd_col} = 0;
    {erase_en, erase_info_sel, erase_parity_sel, erase_we, erase_slot, erase_col} = 0;
    erase_wdata = 0;
    checked_clocks = 0;
    $display("gls: reset released");
    repeat (IDLE_CLOCKS) @(negedge clk);

    // Fill every slot, then rewrite an info and a parity column of the last one
    for (int s = 0; s < SLOTS; s++) fill_slot(s, s % 2);
    erase_column(SLOTS - 1, 40);
    erase_column(SLOTS - 1, 140);
    for (int s = 0; s < SLOTS; s++) check_slot(s);

    // Fill the first slot again from the other writer ports and read it back
    fill_slot(0, 1);
    check_slot(0);
    $display("gls: %0d columns read back", columns_checked);

    $display("gls: %0d clocks checked, %0d unknown control clocks, %0d collisions, %0d errors",
             checked_clocks, unknown_control, collisions, errors);
    if (unknown_control == 0 && errors == 0 && collisions == 0 &&
        columns_checked == (SLOTS + 1) * COLS)
      $display("GLS PASSED");
    else $display("GLS FAILED");
    $finish;
  end

endmodule
