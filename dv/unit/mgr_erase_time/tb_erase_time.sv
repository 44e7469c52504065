// Erase pass timing testbench

module tb_erase_time;
  import crz_pkg::*;

  localparam int unsigned PASSES = 400;
  localparam int unsigned GUARD = 8;
  localparam int unsigned INFO_FIRST = LDPC_SHORTEN;
  localparam int unsigned PARITY_FIRST = LDPC_INFO_COLS * LDPC_Z;
  localparam int unsigned TAIL_FIRST = BLOCKS * BLOCK_BITS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed;
  int errors = 0;

  always #1 clk = ~clk;

  logic                                          start;
  logic             [             1:0]           start_slot;
  logic                                          start_ap;
  logic             [             4:0]           start_count;
  crz_erase_range_t [ERASE_RANGES-1:0]           start_ranges;
  logic                                          busy;
  logic             [             1:0]           slot;
  logic                                          ap;
  logic                                          done;
  logic                                          mem_en;
  logic                                          mem_we;
  logic             [   LLR_SLOTS-1:0]           llr_info_sel;
  logic             [   LLR_SLOTS-1:0]           llr_parity_sel;
  logic             [  LDPC_COL_W-1:0]           mem_col;
  logic             [      LDPC_Z-1:0][LLR_W-1:0] mem_wdata;
  logic             [      LDPC_Z-1:0][LLR_W-1:0] mem_rdata;

  crz_manager_erase dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (1'b0),
      .start         (start),
      .start_slot    (start_slot),
      .start_ap      (start_ap),
      .start_count   (start_count),
      .start_ranges  (start_ranges),
      .busy          (busy),
      .slot          (slot),
      .ap            (ap),
      .done          (done),
      .mem_en        (mem_en),
      .mem_we        (mem_we),
      .llr_info_sel  (llr_info_sel),
      .llr_parity_sel(llr_parity_sel),
      .mem_col       (mem_col),
      .mem_wdata     (mem_wdata),
      .mem_rdata     (mem_rdata)
  );

  // Drive read data that is never zero, so a written zero comes from the mask
  always @(negedge clk) begin
    for (int l = 0; l < int'(LDPC_Z); l++) mem_rdata[l] = LLR_W'(1 + $urandom_range(14));
  end

  // Codeword bit of data bit d, from the layout of the data field
  function automatic int codeword_bit(int d);
    int b, o, s, r;
    if (d >= int'(TAIL_FIRST)) return INFO_FIRST + BLOCKS * BLOCK_CODEWORDS * MOD_OUT_W + d - TAIL_FIRST;
    b = d / BLOCK_BITS;
    o = d % BLOCK_BITS;
    s = o / (MOD_OUT_W + PARITY_GROUP);
    r = o % (MOD_OUT_W + PARITY_GROUP);
    if (r < int'(MOD_OUT_W)) return INFO_FIRST + MOD_OUT_W * (BLOCK_CODEWORDS * b + s) + r;
    return PARITY_FIRST + PARITY_GROUP * ((BLOCK_CODEWORDS - 1) * b + s) + r - MOD_OUT_W;
  endfunction

  // Columns written by one pass, in order, with the run each one masks, and the pass length
  typedef struct {
    int column;
    int low;
    int high;
  } write_t;

  write_t expected_writes[$];
  int expected_clocks;

  task automatic plan_pass(input int count, input crz_erase_range_t ranges[ERASE_RANGES]);
    expected_writes.delete();
    expected_clocks = 2;
    for (int r = 0; r < count; r++) begin
      int first = int'(ranges[r].first) < int'(GUARD) ? 0 : int'(ranges[r].first) - GUARD;
      int last = int'(ranges[r].last) + GUARD > int'(DATA_BITS) - 1 ? DATA_BITS - 1 :
          int'(ranges[r].last) + GUARD;
      int info_low = -1, info_high = -1, parity_low = -1, parity_high = -1;

      for (int d = first; d <= last; d++) begin
        int j = codeword_bit(d);
        if (j < int'(PARITY_FIRST)) begin
          if (info_low < 0 || j < info_low) info_low = j;
          if (j > info_high) info_high = j;
        end else begin
          if (parity_low < 0 || j < parity_low) parity_low = j;
          if (j > parity_high) parity_high = j;
        end
      end

      // Count 7 clocks to convert the range, 3 per column and 1 after each run
      expected_clocks += 8;
      if (info_low >= 0)
        for (int c = info_low / LDPC_Z; c <= info_high / LDPC_Z; c++) begin
          expected_writes.push_back('{c, info_low, info_high});
          expected_clocks += 3;
        end
      if (parity_low >= 0) begin
        for (int c = parity_low / LDPC_Z; c <= parity_high / LDPC_Z; c++) begin
          expected_writes.push_back('{c, parity_low, parity_high});
          expected_clocks += 3;
        end
        expected_clocks += 1;
      end
    end
  endtask

  // Check the column of one write and that exactly the lanes of its run are zero
  task automatic check_write(input int pass, input int index);
    write_t want;
    int wrong = 0;

    if (index >= expected_writes.size()) return;
    want = expected_writes[index];
    if (int'(mem_col) != want.column) begin
      $display("ERROR: pass %0d write %0d to column %0d, expected %0d", pass, index, mem_col,
               want.column);
      errors++;
    end
    for (int l = 0; l < int'(LDPC_Z); l++) begin
      int j = LDPC_Z * want.column + l;
      if ((mem_wdata[l] == '0) != (j >= want.low && j <= want.high)) wrong++;
    end
    if (wrong != 0) begin
      $display("ERROR: pass %0d column %0d: %0d lanes masked wrongly", pass, want.column, wrong);
      errors++;
    end
  endtask

  // Draw sorted ranges, some long and some at the ends of the data field
  task automatic draw_ranges(output int count, output crz_erase_range_t ranges[ERASE_RANGES]);
    int position = $urandom_range(200);
    count = $urandom_range(ERASE_RANGES);
    for (int r = 0; r < count; r++) begin
      int length = ($urandom_range(3) == 0) ? $urandom_range(6000) : $urandom_range(40);
      if (position > int'(DATA_BITS) - 1) position = DATA_BITS - 1;
      ranges[r].first = POS_W'(position);
      position += length;
      if (position > int'(DATA_BITS) - 1 || (r == count - 1 && $urandom_range(4) == 0))
        position = DATA_BITS - 1;
      ranges[r].last = POS_W'(position);
      position += 1 + $urandom_range(2500);
    end
  endtask

  initial begin
    crz_erase_range_t ranges[ERASE_RANGES];
    int count;
    int clocks;
    int writes;
    int longest = 0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_erase_time: seed %0d, %0d passes", seed, PASSES);
    start        = 1'b0;
    start_slot   = '0;
    start_ap     = 1'b0;
    start_count  = '0;
    start_ranges = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int pass = 0; pass < PASSES && errors < 10; pass++) begin
      draw_ranges(count, ranges);
      plan_pass(count, ranges);

      // Start the pass and count clocks until done, noting every written column
      @(negedge clk);
      start        = 1'b1;
      start_slot   = 2'($urandom_range(LLR_SLOTS - 1));
      start_ap     = 1'($urandom_range(1));
      start_count  = 5'(count);
      foreach (ranges[r]) start_ranges[r] = ranges[r];
      @(negedge clk);
      start = 1'b0;
      clocks = 1;
      writes = 0;
      while (!done && clocks < 4000) begin
        if (mem_en && mem_we) check_write(pass, writes++);
        @(negedge clk);
        clocks++;
      end

      if (clocks != expected_clocks) begin
        $display("ERROR: pass %0d with %0d ranges took %0d clocks, expected %0d", pass, count,
                 clocks, expected_clocks);
        errors++;
      end
      if (writes != expected_writes.size()) begin
        $display("ERROR: pass %0d wrote %0d columns, expected %0d", pass, writes,
                 expected_writes.size());
        errors++;
      end
      if (clocks > longest) longest = clocks;
      if (pass % 100 == 0)
        $display("tb_erase_time: pass %0d, %0d ranges, %0d columns, %0d clocks", pass, count,
                 writes, clocks);
      repeat ($urandom_range(3)) @(negedge clk);
    end

    $display("tb_erase_time: longest pass %0d clocks", longest);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
