// APP memory hazard testbench

module crz_ldpc_app_mem_tb;

  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;

  localparam int CLOCKS = 20000;
  localparam int MAX_DELAY = 12;

  logic clk = 1'b0;
  logic rst_n;
  logic clear_pending;
  logic rd_en;
  logic rd_mark;
  logic [LDPC_COL_W-1:0] rd_col;
  logic [LDPC_Z-1:0][APP_W-1:0] rd_data;
  logic wr_en;
  logic [LDPC_COL_W-1:0] wr_col;
  logic [LDPC_Z-1:0][APP_W-1:0] wr_data;
  logic load_en;
  logic [LDPC_COL_W-1:0] load_col;
  logic [LDPC_Z-1:0][APP_W-1:0] load_data;
  logic [LDPC_COLS-1:0] pending;
  logic [LDPC_BANKS-1:0] bank_queued;
  logic queues_empty;

  always #1 clk = !clk;

  crz_ldpc_app_mem dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_pending(clear_pending),
      .rd_en        (rd_en),
      .rd_mark      (rd_mark),
      .rd_col       (rd_col),
      .rd_data      (rd_data),
      .wr_en        (wr_en),
      .wr_col       (wr_col),
      .wr_data      (wr_data),
      .load_en      (load_en),
      .load_col     (load_col),
      .load_data    (load_data),
      .pending      (pending),
      .bank_queued  (bank_queued),
      .queues_empty (queues_empty)
  );

  // Reference contents and columns waiting for their new value
  logic [LDPC_Z-1:0][APP_W-1:0] model[LDPC_COLS];
  int due[LDPC_COLS];
  int errors = 0;
  int reads = 0;
  int held_reads = 0;
  int raw_reads = 0;
  int queued_writes = 0;
  int last_written;

  function automatic logic [LDPC_Z-1:0][APP_W-1:0] random_word();
    logic [LDPC_Z-1:0][APP_W-1:0] word;
    for (int i = 0; i < LDPC_Z / 4; i++) word[4*i+:4] = $urandom();
    return word;
  endfunction

  task automatic idle_inputs();
    rd_en = 1'b0;
    rd_mark = 1'b0;
    rd_col = '0;
    wr_en = 1'b0;
    wr_col = '0;
    wr_data = '0;
    load_en = 1'b0;
    load_col = '0;
    load_data = '0;
    clear_pending = 1'b0;
  endtask

  initial begin
    int seed;
    logic check_pending;
    logic [LDPC_Z-1:0][APP_W-1:0] expected;
    int read_col;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("crz_ldpc_app_mem_tb: seed %0d, %0d clocks of mixed traffic", seed, CLOCKS);
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_pending = 1'b1;
    @(negedge clk);

    // Load every column
    for (int c = 0; c < LDPC_COLS; c++) begin
      idle_inputs();
      load_en = 1'b1;
      load_col = LDPC_COL_W'(c);
      load_data = random_word();
      model[c] = load_data;
      due[c] = -1;
      @(negedge clk);
    end
    idle_inputs();
    last_written  = 0;
    check_pending = 1'b0;
    $display("  loaded %0d columns", LDPC_COLS);

    // Mix marked reads, late write-backs and reads right behind them
    for (int t = 0; t < CLOCKS; t++) begin
      int write_col;
      int candidate;
      idle_inputs();
      if (check_pending) begin
        if (rd_data !== expected) begin
          $display("ERROR: clock %0d read of column %0d returned old data", t, read_col);
          errors++;
        end
        check_pending = 1'b0;
      end

      // Write back the column whose delay ran out first
      write_col = -1;
      for (int c = 0; c < LDPC_COLS; c++) begin
        if (due[c] >= 0 && due[c] <= t && write_col < 0) write_col = c;
      end
      if (write_col >= 0) begin
        wr_en = 1'b1;
        wr_col = LDPC_COL_W'(write_col);
        wr_data = random_word();
        model[write_col] = wr_data;
        due[write_col] = -1;
        last_written = write_col;
      end

      // Read the column just written half of the time, any column otherwise
      candidate = ($urandom_range(0, 1) == 0) ? last_written : $urandom_range(0, LDPC_COLS - 1);
      if ($urandom_range(0, 3) != 0) begin
        if (pending[candidate] || bank_queued[candidate%LDPC_BANKS]
            || (write_col == candidate)) begin
          held_reads++;
        end else begin
          if (due[candidate] >= 0) begin
            $display("ERROR: clock %0d column %0d awaits its write but is not pending", t,
                     candidate);
            errors++;
          end
          rd_en = 1'b1;
          rd_col = LDPC_COL_W'(candidate);
          rd_mark = $urandom_range(0, 2) != 0;
          expected = model[candidate];
          read_col = candidate;
          check_pending = 1'b1;
          reads++;
          if (candidate == last_written && write_col < 0) raw_reads++;
          if (rd_mark) due[candidate] = t + 1 + $urandom_range(0, MAX_DELAY);
        end
      end
      if (wr_en && rd_en && (wr_col % LDPC_BANKS) == (rd_col % LDPC_BANKS)) queued_writes++;
      @(negedge clk);
    end
    idle_inputs();
    repeat (4) @(negedge clk);
    if (!queues_empty) begin
      $display("ERROR: write buffer not empty at the end");
      errors++;
    end
    $display("  %0d reads, %0d held by a pending column or a full buffer, %0d right behind a write",
             reads, held_reads, raw_reads);
    $display("  %0d writes met a read in their bank", queued_writes);
    if (errors == 0 && reads > CLOCKS / 3 && queued_writes > 100) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
