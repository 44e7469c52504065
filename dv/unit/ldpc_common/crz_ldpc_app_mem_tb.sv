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
  logic iter_buffer;
  logic rd_en;
  logic [LDPC_COL_W-1:0] rd_col;
  logic [LDPC_COL_W-1:0] rd_col_next;
  logic [LDPC_Z-1:0][APP_W-1:0] rd_data;
  logic wr_en;
  logic [LDPC_COL_W-1:0] wr_col;
  logic [LDPC_COL_W-1:0] wr_col_next;
  logic [LDPC_Z-1:0][APP_W-1:0] wr_data;
  logic load_en;
  logic load_buffer;
  logic [LDPC_COL_W-1:0] load_col;
  logic [LDPC_Z-1:0][APP_W-1:0] load_data;
  logic out_en;
  logic out_buffer;
  logic [LDPC_COL_W-1:0] out_col;
  logic [LDPC_Z-1:0][APP_W-1:0] out_data;
  logic [LDPC_COLS-1:0] pending;
  logic [LDPC_BANKS-1:0] bank_queued;
  logic queues_empty;

  always #1 clk = !clk;

  // Give the columns a clock ahead, as the layer pipeline does
  always_ff @(posedge clk) begin
    rd_col <= rd_col_next;
    wr_col <= wr_col_next;
  end

  crz_ldpc_app_mem dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_pending(clear_pending),
      .iter_buffer  (iter_buffer),
      .rd_en        (rd_en),
      .rd_col       (rd_col),
      .rd_col_next  (rd_col_next),
      .rd_data      (rd_data),
      .wr_en        (wr_en),
      .wr_col       (wr_col),
      .wr_col_next  (wr_col_next),
      .wr_data      (wr_data),
      .load_en      (load_en),
      .load_buffer  (load_buffer),
      .load_col     (load_col),
      .load_data    (load_data),
      .out_en       (out_en),
      .out_buffer   (out_buffer),
      .out_col      (out_col),
      .out_data     (out_data),
      .pending      (pending),
      .bank_queued  (bank_queued),
      .queues_empty (queues_empty)
  );

  // Reference contents of both buffers and columns waiting for their new value
  logic [LDPC_Z-1:0][APP_W-1:0] model[APP_BUFFERS][LDPC_COLS];
  int due[LDPC_COLS];
  int errors = 0;
  int reads = 0;
  int held_reads = 0;
  int raw_reads = 0;
  int queued_writes = 0;
  int sweep_reads = 0;
  int sweep_loads = 0;
  int swaps = 0;
  int last_written;

  function automatic logic [LDPC_Z-1:0][APP_W-1:0] random_word();
    logic [LDPC_Z-1:0][APP_W-1:0] word;
    for (int i = 0; i < LDPC_Z / 4; i++) word[4*i+:4] = $urandom();
    return word;
  endfunction

  task automatic idle_inputs();
    rd_en = 1'b0;
    wr_en = 1'b0;
    wr_data = '0;
    load_en = 1'b0;
    load_col = '0;
    load_data = '0;
    out_en = 1'b0;
    out_col = '0;
    clear_pending = 1'b0;
  endtask

  // Drain the late write-backs so that the layer pipeline can move to the other buffer
  task automatic drain_writes(input int t);
    int columns[$];
    for (int c = 0; c < LDPC_COLS; c++) begin
      if (due[c] >= 0) columns.push_back(c);
    end
    if (columns.size() > 0) begin
      idle_inputs();
      wr_col_next = LDPC_COL_W'(columns[0]);
      @(negedge clk);
    end
    for (int i = 0; i < columns.size(); i++) begin
      idle_inputs();
      wr_en = 1'b1;
      wr_data = random_word();
      model[iter_buffer][columns[i]] = wr_data;
      due[columns[i]] = -1;
      if (i + 1 < columns.size()) wr_col_next = LDPC_COL_W'(columns[i+1]);
      @(negedge clk);
    end
    idle_inputs();
    while (!queues_empty) @(negedge clk);
  endtask

  initial begin
    int seed;
    logic check_pending;
    logic check_out;
    logic [LDPC_Z-1:0][APP_W-1:0] expected;
    logic [LDPC_Z-1:0][APP_W-1:0] out_expected;
    int read_col;
    int out_read_col;
    int sweep_col;
    int planned_write;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("crz_ldpc_app_mem_tb: seed %0d, %0d clocks of mixed traffic", seed, CLOCKS);
    idle_inputs();
    rd_col_next = '0;
    wr_col_next = '0;
    planned_write = -1;
    iter_buffer = 1'b0;
    load_buffer = 1'b1;
    out_buffer = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_pending = 1'b1;
    @(negedge clk);

    // Load every column of both buffers
    for (int u = 0; u < APP_BUFFERS; u++) begin
      for (int c = 0; c < LDPC_COLS; c++) begin
        idle_inputs();
        load_en = 1'b1;
        load_buffer = 1'(u);
        load_col = LDPC_COL_W'(c);
        load_data = random_word();
        model[u][c] = load_data;
        due[c] = -1;
        @(negedge clk);
      end
    end
    idle_inputs();
    last_written = 0;
    check_pending = 1'b0;
    check_out = 1'b0;
    sweep_col = 0;
    load_buffer = 1'b1;
    out_buffer = 1'b1;
    $display("  loaded %0d columns in each of %0d buffers", LDPC_COLS, APP_BUFFERS);

    // Mix marked reads, late write-backs and reads right behind them in one buffer, with
    // loads and write-out reads in the other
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
      if (check_out) begin
        if (out_data !== out_expected) begin
          $display("ERROR: clock %0d write-out read of column %0d returned old data", t,
                   out_read_col);
          errors++;
        end
        check_out = 1'b0;
      end

      // Swap the buffers now and then, after the write-backs have landed
      if (t % 2500 == 2499) begin
        drain_writes(t);
        iter_buffer = !iter_buffer;
        load_buffer = !iter_buffer;
        out_buffer = !iter_buffer;
        clear_pending = 1'b1;
        swaps++;
        @(negedge clk);
        idle_inputs();
      end

      // Write back the column planned a clock ago, unless a drain has written it already
      write_col = -1;
      if (planned_write >= 0 && due[planned_write] >= 0 && due[planned_write] <= t) begin
        write_col = planned_write;
        wr_en = 1'b1;
        wr_data = random_word();
        model[iter_buffer][write_col] = wr_data;
        due[write_col] = -1;
        last_written = write_col;
      end

      // Read the column planned a clock ago
      candidate = int'(rd_col);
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
          expected = model[iter_buffer][candidate];
          read_col = candidate;
          check_pending = 1'b1;
          reads++;
          if (candidate == last_written && write_col < 0) raw_reads++;
          due[candidate] = t + 1 + $urandom_range(0, MAX_DELAY);
        end
      end

      // Plan the next clock: the column whose delay runs out first, and a read of the column
      // just written half of the time or of any column otherwise
      planned_write = -1;
      for (int c = 0; c < LDPC_COLS; c++) begin
        if (due[c] >= 0 && due[c] <= t + 1 && planned_write < 0) planned_write = c;
      end
      if (planned_write >= 0) wr_col_next = LDPC_COL_W'(planned_write);
      rd_col_next = ($urandom_range(0, 1) == 0) ? LDPC_COL_W'(last_written) :
          LDPC_COL_W'($urandom_range(0, LDPC_COLS - 1));
      if (wr_en && rd_en && (wr_col % LDPC_BANKS) == (rd_col % LDPC_BANKS)) queued_writes++;

      // Sweep the other buffer, loading or reading a column
      if ($urandom_range(0, 1) == 0) begin
        load_en = 1'b1;
        load_col = LDPC_COL_W'(sweep_col);
        load_data = random_word();
        model[load_buffer][sweep_col] = load_data;
        sweep_loads++;
      end else begin
        out_en = 1'b1;
        out_col = LDPC_COL_W'(sweep_col);
        out_expected = model[out_buffer][sweep_col];
        out_read_col = sweep_col;
        check_out = 1'b1;
        sweep_reads++;
      end
      sweep_col = (sweep_col + 1 + $urandom_range(0, 2)) % LDPC_COLS;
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
    $display("  %0d loads and %0d write-out reads in the other buffer, %0d buffer swaps",
             sweep_loads, sweep_reads, swaps);
    if (errors == 0 && reads > CLOCKS / 3 && queued_writes > 100 && sweep_reads > CLOCKS / 4
        && swaps >= 4)
      $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
