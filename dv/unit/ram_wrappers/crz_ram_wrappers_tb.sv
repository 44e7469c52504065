// RAM wrapper testbench

module crz_ram_wrappers_tb;

  localparam int unsigned SP_SHAPES = 9;
  localparam int unsigned RF_SHAPES = 10;

  logic clk = 0;
  logic [SP_SHAPES-1:0] sp_done;
  int sp_errors[SP_SHAPES];
  logic [RF_SHAPES-1:0] rf_done;
  int rf_errors[RF_SHAPES];

  always #1 clk = ~clk;

  // Single-port shapes from flops to macros tiled in width and depth
  crz_ram_sp_check #(
      .WORDS(64),
      .WIDTH(32),
      .EXPECTED_MACRO("flop")
  ) u_sp_flop (
      .clk   (clk),
      .done  (sp_done[0]),
      .errors(sp_errors[0])
  );
  crz_ram_sp_check #(
      .WORDS(256),
      .WIDTH(32),
      .EXPECTED_MACRO("256x32")
  ) u_sp_single (
      .clk   (clk),
      .done  (sp_done[1]),
      .errors(sp_errors[1])
  );
  crz_ram_sp_check #(
      .WORDS(256),
      .WIDTH(100),
      .EXPECTED_MACRO("256x34"),
      .EXPECTED_COLS(3)
  ) u_sp_wide (
      .clk   (clk),
      .done  (sp_done[2]),
      .errors(sp_errors[2])
  );
  crz_ram_sp_check #(
      .WORDS(1024),
      .WIDTH(32),
      .EXPECTED_MACRO("256x32"),
      .EXPECTED_ROWS(4)
  ) u_sp_deep (
      .clk   (clk),
      .done  (sp_done[3]),
      .errors(sp_errors[3])
  );
  crz_ram_sp_check #(
      .WORDS(300),
      .WIDTH(70),
      .EXPECTED_MACRO("64x25"),
      .EXPECTED_ROWS(5),
      .EXPECTED_COLS(3)
  ) u_sp_both (
      .clk   (clk),
      .done  (sp_done[4]),
      .errors(sp_errors[4])
  );
  crz_ram_sp_check #(
      .WORDS(600),
      .WIDTH(40),
      .EXPECTED_MACRO("128x64"),
      .EXPECTED_ROWS(5)
  ) u_sp_odd_rows (
      .clk   (clk),
      .done  (sp_done[5]),
      .errors(sp_errors[5])
  );
  crz_ram_sp_check #(
      .WORDS(2048),
      .WIDTH(8),
      .EXPECTED_MACRO("2048x39")
  ) u_sp_narrow (
      .clk   (clk),
      .done  (sp_done[6]),
      .errors(sp_errors[6])
  );

  crz_ram_sp_check #(
      .WORDS(15),
      .WIDTH(600),
      .EXPECTED_MACRO("64x28"),
      .EXPECTED_COLS(22)
  ) u_sp_shallow (
      .clk   (clk),
      .done  (sp_done[7]),
      .errors(sp_errors[7])
  );

  // APP bank of the decoder at a lifting size of 8, a macro below the flop limit
  crz_ram_sp_check #(
      .WORDS         (38),
      .WIDTH         (64),
      .EXPECTED_MACRO("64x25"),
      .EXPECTED_COLS (3),
      .ALWAYS_MACRO  (1'b1)
  ) u_sp_reduced (
      .clk   (clk),
      .done  (sp_done[8]),
      .errors(sp_errors[8])
  );

  // 1R1W shapes
  crz_ram_1r1w_check #(
      .WORDS(32),
      .WIDTH(16),
      .EXPECTED_MACRO("flop")
  ) u_rf_flop (
      .clk   (clk),
      .done  (rf_done[0]),
      .errors(rf_errors[0])
  );
  crz_ram_1r1w_check #(
      .WORDS(128),
      .WIDTH(64),
      .EXPECTED_MACRO("128x64")
  ) u_rf_single (
      .clk   (clk),
      .done  (rf_done[1]),
      .errors(rf_errors[1])
  );
  crz_ram_1r1w_check #(
      .WORDS(256),
      .WIDTH(64),
      .EXPECTED_MACRO("128x64"),
      .EXPECTED_ROWS(2)
  ) u_rf_deep (
      .clk   (clk),
      .done  (rf_done[2]),
      .errors(rf_errors[2])
  );
  crz_ram_1r1w_check #(
      .WORDS(100),
      .WIDTH(100),
      .EXPECTED_MACRO("128x64"),
      .EXPECTED_COLS(2)
  ) u_rf_wide (
      .clk   (clk),
      .done  (rf_done[3]),
      .errors(rf_errors[3])
  );
  crz_ram_1r1w_check #(
      .WORDS(200),
      .WIDTH(50),
      .EXPECTED_MACRO("128x64"),
      .EXPECTED_ROWS(2)
  ) u_rf_padded (
      .clk   (clk),
      .done  (rf_done[4]),
      .errors(rf_errors[4])
  );
  crz_ram_1r1w_check #(
      .WORDS(64),
      .WIDTH(128),
      .EXPECTED_MACRO("64x64"),
      .EXPECTED_COLS(2)
  ) u_rf_64 (
      .clk   (clk),
      .done  (rf_done[5]),
      .errors(rf_errors[5])
  );
  crz_ram_1r1w_check #(
      .WORDS(32),
      .WIDTH(200),
      .EXPECTED_MACRO("32x46"),
      .EXPECTED_COLS(5)
  ) u_rf_32 (
      .clk   (clk),
      .done  (rf_done[6]),
      .errors(rf_errors[6])
  );

  crz_ram_1r1w_check #(
      .WORDS(15),
      .WIDTH(700),
      .EXPECTED_MACRO("32x46"),
      .EXPECTED_COLS(16)
  ) u_rf_shallow (
      .clk   (clk),
      .done  (rf_done[7]),
      .errors(rf_errors[7])
  );

  // Check-state and message-sign memories of the decoder at a lifting size of 8
  crz_ram_1r1w_check #(
      .WORDS         (15),
      .WIDTH         (128),
      .EXPECTED_MACRO("32x46"),
      .EXPECTED_COLS (3),
      .ALWAYS_MACRO  (1'b1)
  ) u_rf_reduced_state (
      .clk   (clk),
      .done  (rf_done[8]),
      .errors(rf_errors[8])
  );

  crz_ram_1r1w_check #(
      .WORDS         (442),
      .WIDTH         (8),
      .EXPECTED_MACRO("128x64"),
      .EXPECTED_ROWS (4),
      .ALWAYS_MACRO  (1'b1)
  ) u_rf_reduced_sign (
      .clk   (clk),
      .done  (rf_done[9]),
      .errors(rf_errors[9])
  );

  // Seed the generator and wait for every shape
  initial begin
    int seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("ram_wrappers: seed %0d", seed);
    void'($urandom(seed));
    wait (&sp_done && &rf_done);
    total = 0;
    foreach (sp_errors[i]) total += sp_errors[i];
    foreach (rf_errors[i]) total += rf_errors[i];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
