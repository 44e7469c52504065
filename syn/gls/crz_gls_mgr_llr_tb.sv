// Channel LLR buffer gate-level testbench

`timescale 1ns / 10ps

module crz_gls_mgr_llr_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CLOCKS = 16;
  localparam integer REPORT_ERRORS = 10;
  localparam integer FILL_TIMEOUT = 64;

  // Code, lane and buffer sizes, which the netlist ports carry as plain vectors
  localparam integer LANES = 8;
  localparam integer Z = 256;
  localparam integer LLR_W = 6;
  localparam integer COLS = 152;
  localparam integer COL_W = 8;
`ifdef GLS_SLOTS
  localparam integer LLR_SLOTS = `GLS_SLOTS;
`else
  localparam integer LLR_SLOTS = 3;
`endif
  localparam integer FILLS = (LLR_SLOTS < 2) ? 2 : LLR_SLOTS;
  localparam integer DATA_BITS = 38690;
  localparam integer DATA_WORDS = (DATA_BITS + LANES - 1) / LANES;
  localparam integer SHORTEN = 222;
  localparam [LLR_W-1:0] KNOWN_ZERO = 6'd31;

  logic                     clk;
  logic                     rst_n;
  logic                     clear;
  logic                     live_valid;
  logic                     live_first;
  logic                     live_last;
  logic   [LANES*LLR_W-1:0] live_llr;
  logic   [            1:0] live_llr_slot;
  logic                     replay_valid;
  logic                     replay_first;
  logic                     replay_last;
  logic   [LANES*LLR_W-1:0] replay_llr;
  logic   [            1:0] replay_llr_slot;
  logic   [            1:0] fill_done;
  logic   [            3:0] fill_slot;
  logic                     rd_en;
  logic   [            1:0] rd_slot;
  logic   [      COL_W-1:0] rd_col;
  logic   [    Z*LLR_W-1:0] rd_data;
  logic                     erase_en;
  logic   [  LLR_SLOTS-1:0] erase_info_sel;
  logic   [  LLR_SLOTS-1:0] erase_parity_sel;
  logic                     erase_we;
  logic   [            1:0] erase_slot;
  logic   [      COL_W-1:0] erase_col;
  logic   [    Z*LLR_W-1:0] erase_wdata;
  logic   [    Z*LLR_W-1:0] erase_rdata;
  logic                     collision;

  // Reference LLRs of every slot in codeword order
  logic   [      LLR_W-1:0] expected         [LLR_SLOTS] [COLS*Z];
  logic   [      LLR_W-1:0] values           [DATA_BITS];

  integer                   checked_clocks;
  integer                   unknown_control;
  integer                   errors;
  integer                   seed;
  integer                   fills;
  integer                   columns_checked;
  integer                   collisions;

  crz_mgr_llr_syn u_dut (.*);

  initial clk = 1'b0;
  always #1.1765 clk = !clk;

  // Check the control outputs at every falling edge after reset
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      checked_clocks = checked_clocks + 1;
      if (^{fill_done, collision} === 1'bx) begin
        if (unknown_control < REPORT_ERRORS)
          $display(
              "clock %0d: unknown control output (fill_done %b, collision %b)",
              checked_clocks,
              fill_done,
              collision
          );
        unknown_control = unknown_control + 1;
      end
      if (collision === 1'b1) collisions = collisions + 1;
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

  // Send one frame of random LLRs on the live or the replay stream and wait for its fill
  task automatic fill_slot_from(input integer writer, input integer slot);
    integer waited;
    for (int d = 0; d < DATA_BITS; d++) begin
      values[d] = LLR_W'($urandom % 63 - 31);
      expected[slot][codeword_bit(d)] = values[d];
    end
    for (int c = 0; c < SHORTEN; c++) expected[slot][c] = KNOWN_ZERO;
    for (int k = 0; k < DATA_WORDS; k++) begin
      logic [LANES*LLR_W-1:0] word;
      for (int i = 0; i < LANES; i++) begin
        word[LLR_W*i+:LLR_W] = (k * LANES + i < DATA_BITS) ? values[k*LANES+i] : '0;
      end
      if (writer == 0) begin
        {live_valid, live_first, live_last} = {1'b1, k == 0, k == DATA_WORDS - 1};
        live_llr = word;
        live_llr_slot = 2'(slot);
      end else begin
        {replay_valid, replay_first, replay_last} = {1'b1, k == 0, k == DATA_WORDS - 1};
        replay_llr = word;
        replay_llr_slot = 2'(slot);
      end
      @(negedge clk);
    end
    {live_valid, live_first, live_last, replay_valid, replay_first, replay_last} = 0;
    waited = 0;
    while (!(fill_done[writer] === 1'b1) && waited < FILL_TIMEOUT) begin
      @(negedge clk);
      waited = waited + 1;
    end
    if (fill_done[writer] !== 1'b1 || fill_slot[2*writer+:2] !== 2'(slot)) begin
      $display("writer %0d: no fill of slot %0d within %0d clocks", writer, slot, FILL_TIMEOUT);
      errors = errors + 1;
    end
    fills = fills + 1;
    repeat (4) @(negedge clk);
  endtask

  // Read every column of one slot and compare every lane
  task automatic check_slot(input integer slot);
    integer wrong;
    wrong = 0;
    for (int c = 0; c <= COLS; c++) begin
      rd_en   = (c < COLS);
      rd_slot = 2'(slot);
      rd_col  = COL_W'(c);
      @(negedge clk);
      if (c >= 1) begin
        for (int l = 0; l < Z; l++) begin
          if (rd_data[LLR_W*l+:LLR_W] !== expected[slot][Z*(c-1)+l]) begin
            if (wrong < 3)
              $display(
                  "slot %0d: codeword bit %0d is %0d, expected %0d",
                  slot,
                  Z * (c - 1) + l,
                  rd_data[LLR_W*l+:LLR_W],
                  expected[slot][Z*(c-1)+l]
              );
            wrong = wrong + 1;
          end
        end
        columns_checked = columns_checked + 1;
      end
    end
    rd_en = 1'b0;
    if (wrong != 0) errors = errors + 1;
  endtask

  // Rewrite one column through the erase port and read it back there
  task automatic erase_column(input integer slot, input integer col);
    logic [Z*LLR_W-1:0] word;
    for (int l = 0; l < Z; l++) begin
      word[LLR_W*l+:LLR_W] = (l % 3 == 0) ? '0 : expected[slot][Z*col+l];
      expected[slot][Z*col+l] = word[LLR_W*l+:LLR_W];
    end
    erase_en = 1'b1;
    erase_we = 1'b1;
    erase_slot = 2'(slot);
    erase_col = COL_W'(col);
    erase_info_sel = (col < 137) ? LLR_SLOTS'(1 << slot) : '0;
    erase_parity_sel = (col < 137) ? '0 : LLR_SLOTS'(1 << slot);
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
    fills = 0;
    columns_checked = 0;
    collisions = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n = 1'b0;
    {clear, live_valid, live_first, live_last, live_llr, live_llr_slot} = 'x;
    {replay_valid, replay_first, replay_last, replay_llr, replay_llr_slot} = 'x;
    {rd_en, rd_slot, rd_col} = 'x;
    {erase_en, erase_info_sel, erase_parity_sel, erase_we, erase_slot, erase_col} = 'x;
    erase_wdata = 'x;
    repeat (RESET_CYCLES) @(negedge clk);

    // Release reset with idle inputs
    rst_n = 1'b1;
    {clear, live_valid, live_first, live_last, live_llr, live_llr_slot} = 0;
    {replay_valid, replay_first, replay_last, replay_llr, replay_llr_slot} = 0;
    {rd_en, rd_slot, rd_col} = 0;
    {erase_en, erase_info_sel, erase_parity_sel, erase_we, erase_slot, erase_col} = 0;
    erase_wdata = 0;
    checked_clocks = 0;
    $display("gls: reset released");
    repeat (IDLE_CLOCKS) @(negedge clk);

    // Fill every slot, from the live and the replay stream in turn
    for (int f = 0; f < FILLS; f++) fill_slot_from(f % 2, f % LLR_SLOTS);
    $display("gls: %0d frames stored", fills);

    // Rewrite an info and a parity column of the last slot, then read every slot back
    erase_column(LLR_SLOTS - 1, 40);
    erase_column(LLR_SLOTS - 1, 140);
    for (int s = 0; s < LLR_SLOTS; s++) check_slot(s);
    $display("gls: %0d columns read back", columns_checked);

    $display("gls: %0d clocks checked, %0d unknown control clocks, %0d collisions, %0d errors",
             checked_clocks, unknown_control, collisions, errors);
    if (unknown_control == 0 && errors == 0 && collisions == 0 && fills == FILLS &&
        columns_checked == LLR_SLOTS * COLS)
      $display("GLS PASSED");
    else $display("GLS FAILED");
    $finish;
  end

endmodule
