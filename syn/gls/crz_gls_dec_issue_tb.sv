// LDPC issue piece gate-level testbench

`timescale 1ns / 10ps

module crz_gls_dec_issue_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CLOCKS = 16;
  localparam integer REPORT_ERRORS = 10;
  localparam integer TIMEOUT = 20000;

  // Code and piece sizes, which the netlist ports carry as plain vectors
  localparam integer COLS = 152;
  localparam integer EDGES = 442;
  localparam integer LAYERS = 15;
  localparam integer BANKS = 4;
  localparam integer COL_W = 8;
  localparam integer EDGE_W = 9;
  localparam integer IDX_W = 5;
  localparam integer LAYER_W = 4;
  localparam integer COUNT_W = 10;
  localparam integer SHIFT_W = 8;
  localparam integer QFIFO_WORDS = 64;
  localparam integer APP_WIDTH = 224;
  localparam integer STATE_WIDTH = 368;

  // Layers issued per run, and the clocks from a read to its write-back
  localparam integer RUN_LAYERS = 2 * LAYERS;
  localparam integer WRITE_DELAY = 40;
  localparam integer STRESS_DELAY = 150;

  logic                     clk;
  logic                     rst_n;
  logic                     restart;
  logic                     iterating;
  logic                     halt;
  logic                     stop;
  logic   [    COUNT_W-1:0] layer_limit;
  logic   [    COUNT_W-1:0] wb_released;
  logic   [            6:0] qfifo_count;
  logic                     issue_go;
  logic   [     EDGE_W-1:0] issue_edge;
  logic   [      IDX_W-1:0] issue_index;
  logic   [    LAYER_W-1:0] issue_layer;
  logic                     issue_parity;
  logic   [      COL_W-1:0] issue_col;
  logic   [    SHIFT_W-1:0] issue_shift;
  logic                     issue_first;
  logic                     issue_last;
  logic                     iter_buffer;
  logic   [  APP_WIDTH-1:0] rd_data;
  logic                     wr_en;
  logic   [      COL_W-1:0] wr_col;
  logic   [      COL_W-1:0] wr_col_next;
  logic   [  APP_WIDTH-1:0] wr_data;
  logic                     load_en;
  logic                     load_buffer;
  logic   [      COL_W-1:0] load_col;
  logic   [  APP_WIDTH-1:0] load_data;
  logic                     out_en;
  logic                     out_buffer;
  logic   [      COL_W-1:0] out_col;
  logic   [  APP_WIDTH-1:0] out_data;
  logic   [      BANKS-1:0] bank_queued;
  logic                     queues_empty;
  logic                     state_read_next;
  logic   [    LAYER_W-1:0] state_read_layer_next;
  logic   [STATE_WIDTH-1:0] state_rdata;
  logic                     state_write_next;
  logic   [    LAYER_W-1:0] state_write_layer_next;
  logic   [STATE_WIDTH-1:0] state_wdata;

  // Reference contents and the edge table from the code header
  logic   [  APP_WIDTH-1:0] app_model              [      2] [COLS];
  logic   [STATE_WIDTH-1:0] state_model            [ LAYERS];
  integer                   edge_col               [  EDGES];
  integer                   edge_shift             [  EDGES];
  integer                   edge_last              [  EDGES];

  // Reads in flight, kept for their write-back
  integer                   issued_col             [TIMEOUT];
  integer                   issued_last            [TIMEOUT];
  logic                     issued                 [TIMEOUT];
  integer                   outstanding            [   COLS];

  integer                   checked_clocks;
  integer                   unknown_control;
  integer                   errors;
  integer                   reads_checked;
  integer                   seed;
  integer                   file;
  integer                   fields;
  integer                   edge_count;
  integer                   writes_done;
  integer                   layers_written;
  integer                   clock;
  logic                     read_pending;
  logic   [  APP_WIDTH-1:0] read_expected;
  integer                   read_col;

  crz_dec_issue_syn u_dut (.*);

  initial clk = 1'b0;
  always #1.1765 clk = !clk;

  // Check the control outputs at every falling edge after reset
  always @(negedge clk) begin
    if (checked_clocks >= 0) begin
      checked_clocks = checked_clocks + 1;
      if (^{issue_go, issue_first, issue_last, issue_edge, bank_queued,
            queues_empty} === 1'bx) begin
        if (unknown_control < REPORT_ERRORS)
          $display(
              "clock %0d: unknown control output (issue_go %b, bank_queued %b, empty %b)",
              checked_clocks,
              issue_go,
              bank_queued,
              queues_empty
          );
        unknown_control = unknown_control + 1;
      end
    end
  end

  // Report a value that differs from the expected one
  task automatic expect_value(input string name, input integer value, input integer expected);
    if (value !== expected) begin
      if (errors < REPORT_ERRORS)
        $display("clock %0d: %0s is %0d, expected %0d", checked_clocks, name, value, expected);
      errors = errors + 1;
    end
  endtask

  task automatic expect_word(input string name, input integer index, input logic [511:0] value,
                             input logic [511:0] expected);
    if (value !== expected) begin
      if (errors < REPORT_ERRORS)
        $display("clock %0d: %0s %0d differs from the reference", checked_clocks, name, index);
      errors = errors + 1;
    end
  endtask

  function automatic logic [511:0] random_word();
    logic [511:0] word;
    for (int w = 0; w < 16; w++) word[32*w+:32] = $urandom;
    return word;
  endfunction

  // Drive every input but the clock and reset to one value
  task automatic drive_inputs(input logic value);
    {restart, iterating, halt, stop} = {4{value}};
    layer_limit = {COUNT_W{value}};
    wb_released = {COUNT_W{value}};
    qfifo_count = {7{value}};
    iter_buffer = value;
    {wr_en, wr_col, wr_col_next} = {(1 + 2 * COL_W) {value}};
    wr_data = {APP_WIDTH{value}};
    {load_en, load_buffer, load_col} = {(2 + COL_W) {value}};
    load_data = {APP_WIDTH{value}};
    {out_en, out_buffer, out_col} = {(2 + COL_W) {value}};
    {state_read_next, state_read_layer_next} = {(1 + LAYER_W) {value}};
    {state_write_next, state_write_layer_next} = {(1 + LAYER_W) {value}};
    state_wdata = {STATE_WIDTH{value}};
  endtask

  // Read every column of one buffer through the write-out port
  task automatic check_buffer(input integer buffer);
    for (int c = 0; c < COLS; c++) begin
      out_en = 1'b1;
      out_buffer = buffer[0];
      out_col = COL_W'(c);
      @(negedge clk);
      out_en = 1'b0;
      expect_word("write-out column", c, 512'(out_data), 512'(app_model[buffer][c]));
    end
  endtask

  // Issue two iterations on one buffer and write every read back after a fixed delay
  // In the stress run the layer and message counts are held open and the delay exceeds the
  // distance between two reads of a column, so only the pending bits can hold a read back.
  task automatic run_issue(input integer buffer, input integer delay, input logic stress);
    integer edges, reads, layers_issued, stalls;
    iter_buffer = buffer[0];
    layer_limit = COUNT_W'(RUN_LAYERS);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    iterating = 1'b1;
    edges = 0;
    reads = 0;
    stalls = 0;
    layers_issued = 0;
    writes_done = 0;
    layers_written = 0;
    read_pending = 1'b0;
    for (int t = 0; t < TIMEOUT; t++) issued[t] = 1'b0;
    for (int c = 0; c < COLS; c++) outstanding[c] = 0;
    for (clock = 0; clock < TIMEOUT; clock++) begin
      // Check the word read in the clock before
      if (read_pending) begin
        expect_word("issued read of column", read_col, 512'(rd_data), 512'(read_expected));
        reads = reads + 1;
      end
      read_pending = 1'b0;

      // Write back the read taken delay clocks ago
      wr_en = 1'b0;
      if (clock >= delay && issued[clock-delay]) begin
        wr_en   = 1'b1;
        wr_col  = COL_W'(issued_col[clock-delay]);
        wr_data = APP_WIDTH'(random_word());
      end
      wr_col_next = (clock + 1 >= delay && issued[clock+1-delay]) ?
          COL_W'(issued_col[clock+1-delay]) : wr_col;
      wb_released = COUNT_W'(stress ? layers_issued : layers_written);
      qfifo_count = stress ? 7'd0 : 7'(edges - writes_done);
      #0.1;

      // Take this clock's read, before this clock's write reaches the model
      if (issue_go === 1'b1) begin
        expect_value("issue_col", issue_col, edge_col[edges%EDGES]);
        expect_value("issue_shift", issue_shift, edge_shift[edges%EDGES]);
        expect_value("issue_last", issue_last, edge_last[edges%EDGES]);

        // A column must not be read again before its write-back has arrived
        expect_value("reads of the column without write-back", outstanding[issue_col], 0);
        outstanding[issue_col] = outstanding[issue_col] + 1;
        issued[clock] = 1'b1;
        issued_col[clock] = issue_col;
        issued_last[clock] = issue_last;
        read_pending = 1'b1;
        read_col = issue_col;
        read_expected = app_model[buffer][issue_col];
        edges = edges + 1;
        if (issue_last) layers_issued = layers_issued + 1;
      end else if (edges < 2 * EDGES) begin
        stalls = stalls + 1;
      end
      if (wr_en) begin
        app_model[buffer][wr_col] = wr_data;
        outstanding[wr_col] = outstanding[wr_col] - 1;
        writes_done = writes_done + 1;
        if (issued_last[clock-delay]) layers_written = layers_written + 1;
      end
      @(negedge clk);
      if (layers_written == RUN_LAYERS && queues_empty === 1'b1) break;
    end
    wr_en = 1'b0;
    iterating = 1'b0;
    expect_value("layers written back", layers_written, RUN_LAYERS);
    expect_value("edges issued", edges, 2 * EDGES);
    expect_value("reads checked", reads, 2 * EDGES);
    if (stress && stalls == 0) begin
      $display("gls: the stress run never held a read back");
      errors = errors + 1;
    end
    $display(
        "gls: buffer %0d, write delay %0d: %0d edges issued, %0d reads checked, %0d clocks held back",
        buffer, delay, edges, reads, stalls);

    // Read the written buffer back through the write-out port
    repeat (4) @(negedge clk);
    check_buffer(buffer);
    edge_count = edge_count + edges;
    reads_checked = reads_checked + reads;
  endtask

  initial begin
    checked_clocks = -1;
    unknown_control = 0;
    errors = 0;
    reads_checked = 0;
    edge_count = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Read the edge table
    begin
      string vector_file;
      if (!$value$plusargs("vectors=%s", vector_file)) begin
        $display("GLS FAILED: no +vectors file given");
        $finish;
      end
      file = $fopen(vector_file, "r");
      if (file == 0) begin
        $display("GLS FAILED: cannot open %0s", vector_file);
        $finish;
      end
      for (int e = 0; e < EDGES; e++) begin
        fields = $fscanf(file, "%d %d %d\n", edge_col[e], edge_shift[e], edge_last[e]);
        if (fields != 3) begin
          $display("GLS FAILED: unreadable edge %0d in %0s", e, vector_file);
          $finish;
        end
      end
      $fclose(file);
    end

    // Hold reset with unknown inputs, so only the reset port clears the flops
    rst_n = 1'b0;
    drive_inputs(1'bx);
    repeat (RESET_CYCLES) @(negedge clk);

    // Release reset with idle inputs
    rst_n = 1'b1;
    drive_inputs(1'b0);
    checked_clocks = 0;
    $display("gls: reset released");
    repeat (IDLE_CLOCKS) @(negedge clk);
    expect_value("issue_go while idle", issue_go, 0);
    expect_value("queues_empty", queues_empty, 1);

    // Load both buffers with random words and read one back
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < COLS; c++) begin
        app_model[b][c] = APP_WIDTH'(random_word());
        load_en = 1'b1;
        load_buffer = b[0];
        load_col = COL_W'(c);
        load_data = app_model[b][c];
        @(negedge clk);
      end
    end
    load_en = 1'b0;
    check_buffer(1);
    $display("gls: both buffers loaded, buffer 1 read back");

    // Write and read every layer of the check-state slice
    for (int l = 0; l < LAYERS; l++) begin
      state_model[l] = STATE_WIDTH'(random_word());
      state_write_next = 1'b1;
      state_write_layer_next = LAYER_W'(l);
      @(negedge clk);
      state_write_next = 1'b0;
      state_wdata = state_model[l];
      @(negedge clk);
    end
    for (int l = 0; l < LAYERS; l++) begin
      state_read_next = 1'b1;
      state_read_layer_next = LAYER_W'(LAYERS - 1 - l);
      @(negedge clk);
      state_read_next = 1'b0;
      @(negedge clk);
      expect_word("check-state layer", LAYERS - 1 - l, 512'(state_rdata),
                  512'(state_model[LAYERS-1-l]));
    end
    $display("gls: check-state slice written and read back");

    // Issue two iterations on each buffer, the second time with reads held back by pending writes
    run_issue(0, WRITE_DELAY, 1'b0);
    run_issue(1, STRESS_DELAY, 1'b1);

    $display("gls: %0d clocks checked, %0d unknown control clocks, %0d value errors",
             checked_clocks, unknown_control, errors);
    if (unknown_control == 0 && errors == 0 && edge_count == 4 * EDGES &&
        reads_checked == 4 * EDGES)
      $display("GLS PASSED");
    else $display("GLS FAILED");
    $finish;
  end

endmodule
