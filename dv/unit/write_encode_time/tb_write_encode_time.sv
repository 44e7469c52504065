// Sector encoding time

module tb_write_encode_time;
  import crz_pkg::*;
  import crz_write_pkg::*;

  localparam int unsigned BUDGET = 1100;

  logic                   clk;
  logic                   rst_n;
  logic                   abort;
  logic                   word_valid;
  logic [      AXI_W-1:0] word_data;
  logic                   busy;
  logic                   done;
  logic                   code_we;
  logic [CODE_ADDR_W-1:0] code_addr;
  logic [2*MOD_OUT_W-1:0] code_wdata;
  logic                   row_re;
  logic [      ROW_W-1:0] row_raddr;
  logic [     LDPC_Z-1:0] row_rdata;
  logic                   row_we;
  logic [      ROW_W-1:0] row_waddr;
  logic [     LDPC_Z-1:0] row_wdata;

  crz_write_encoder u_encoder (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .word_valid(word_valid),
      .word_data (word_data),
      .busy      (busy),
      .done      (done),
      .code_we   (code_we),
      .code_addr (code_addr),
      .code_wdata(code_wdata),
      .row_re    (row_re),
      .row_raddr (row_raddr),
      .row_rdata (row_rdata),
      .row_we    (row_we),
      .row_waddr (row_waddr),
      .row_wdata (row_wdata)
  );

  // Model the row RAM, read one clock after the address
  logic [LDPC_Z-1:0] rows[2**ROW_W];

  always @(posedge clk) begin
    if (row_we) rows[row_waddr] <= row_wdata;
    if (row_re) row_rdata <= rows[row_raddr];
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  int cycle = 0;
  int code_writes = 0;
  int parity_writes = 0;

  always @(posedge clk) begin
    cycle++;
    if (code_we) code_writes++;
    if (row_we && u_encoder.solving) parity_writes++;
  end

  // Encode sectors at one word per clock and time each one
  initial begin
    int seed;
    int errors = 0;
    int first;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    abort = 1'b0;
    word_valid = 1'b0;
    word_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int s = 0; s < 3; s++) begin
      code_writes = 0;
      parity_writes = 0;
      first = cycle;
      for (int i = 0; i <= SECTOR_WORDS; i++) begin
        word_valid <= 1'b1;
        word_data  <= $urandom;
        @(posedge clk);
      end
      word_valid <= 1'b0;
      while (!done && cycle - first < 2 * BUDGET) @(posedge clk);
      $display(
          "sector %0d: encoded %0d clocks after its first word, %0d code words, %0d parity words",
          s, cycle - first, code_writes, parity_writes);
      if (!done || cycle - first > BUDGET) errors++;
      if (code_writes != CODE_WORDS || parity_writes != PARITY_WORDS) errors++;
      @(posedge clk);
      if (busy) errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
