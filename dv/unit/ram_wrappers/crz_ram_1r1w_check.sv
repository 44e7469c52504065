// Random traffic check of one 1R1W RAM shape

module crz_ram_1r1w_check #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned CLOCKS = 20000,
    parameter string EXPECTED_MACRO = "flop",
    parameter int unsigned EXPECTED_ROWS = 1,
    parameter int unsigned EXPECTED_COLS = 1,
    parameter bit ALWAYS_MACRO = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  logic [ WIDTH-1:0] model            [WORDS];
  bit                written          [WORDS];
  logic [ WIDTH-1:0] expected;
  bit                expect_valid;
  int                reads_checked;
  int                run_errors;
  int                shape_errors = 0;
  int                collisions;

  crz_ram_1r1w #(
      .WORDS       (WORDS),
      .WIDTH       (WIDTH),
      .ALWAYS_MACRO(ALWAYS_MACRO)
  ) u_ram (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Check the macro choice against the tiling rule
  if (WORDS * WIDTH > 4096 || ALWAYS_MACRO) begin : g_shape
    initial begin
      string name;
      name = $sformatf("%0dx%0d", u_ram.g_macro.MACRO_WORDS, u_ram.g_macro.MACRO_WIDTH);
      $display("ram_1r1w %0dx%0d: register file %s, %0d rows, %0d columns", WORDS, WIDTH, name,
               u_ram.g_macro.ROWS, u_ram.g_macro.COLS);
      if (name != EXPECTED_MACRO || u_ram.g_macro.ROWS != EXPECTED_ROWS
          || u_ram.g_macro.COLS != EXPECTED_COLS) begin
        $display("ERROR: ram_1r1w %0dx%0d expected %s, %0d x %0d", WORDS, WIDTH, EXPECTED_MACRO,
                 EXPECTED_ROWS, EXPECTED_COLS);
        shape_errors++;
      end
    end
  end else begin : g_flop_shape
    initial begin
      $display("ram_1r1w %0dx%0d: flop array", WORDS, WIDTH);
      if (EXPECTED_MACRO != "flop") begin
        $display("ERROR: ram_1r1w %0dx%0d expected %s", WORDS, WIDTH, EXPECTED_MACRO);
        shape_errors++;
      end
    end
  end

  assign errors = run_errors + shape_errors;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] word;
    for (int i = 0; i < CHUNKS; i++) word[i*32+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // Pick an address, often from a few hot words so reads meet writes
  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(2) == 0) return ADDR_W'($urandom_range(3));
    if ($urandom_range(7) == 0) return ADDR_W'(WORDS - 1);
    return ADDR_W'($urandom_range(WORDS - 1));
  endfunction

  initial begin
    run_errors = 0;
    done = 0;
    reads_checked = 0;
    collisions = 0;
    expect_valid = 0;
    re = 0;
    we = 0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    for (int i = 0; i < WORDS; i++) written[i] = 0;

    // Drive on the falling edge, check the read of the clock before
    repeat (CLOCKS) begin
      @(negedge clk);
      if (expect_valid) begin
        reads_checked++;
        if (rdata !== expected) begin
          run_errors++;
          if (run_errors < 10)
            $display(
                "ERROR: ram_1r1w %0dx%0d at %0t: rdata %h, expected %h",
                WORDS,
                WIDTH,
                $time,
                rdata,
                expected
            );
        end
      end

      re = $urandom_range(3) != 0;
      we = $urandom_range(3) != 0;
      raddr = random_address();
      waddr = random_address();
      wdata = random_word();

      // Read sees the contents before this clock's write
      if (re) begin
        expect_valid = written[raddr];
        expected = model[raddr];
        if (we && raddr == waddr && written[raddr]) collisions++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1;
      end
    end

    @(negedge clk);
    re = 0;
    we = 0;
    $display("ram_1r1w %0dx%0d: %0d reads checked, %0d same-address collisions, %0d errors", WORDS,
             WIDTH, reads_checked, collisions, run_errors);
    if (reads_checked < CLOCKS / 4 || collisions < CLOCKS / 100) begin
      $display("ERROR: ram_1r1w %0dx%0d: too few reads or collisions", WORDS, WIDTH);
      run_errors++;
    end
    done = 1;
  end

endmodule
