// CRC-32 unit test

module tb_write_crc;

  logic        clk;
  logic        rst_n;
  logic        clear;
  logic        valid;
  logic [31:0] data;
  logic [31:0] crc;

  int          errors = 0;
  int          checks = 0;

  crz_crc32 u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .valid(valid),
      .data (data),
      .crc  (crc)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Bytewise reflected CRC-32
  function automatic logic [31:0] reference(int unsigned words[$]);
    logic [31:0] value = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int b = 0; b < 4; b++) begin
        value ^= (words[w] >> (8 * b)) & 8'hFF;
        for (int j = 0; j < 8; j++) value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      end
    end
    return ~value;
  endfunction

  // Send words with random gaps and check the result the clock after the last word
  task automatic run(string name, int unsigned words[$], logic [31:0] expected);
    foreach (words[i]) begin
      while ($urandom_range(
          3
      ) == 0) begin
        valid <= 1'b0;
        clear <= 1'b0;
        @(posedge clk);
      end
      clear <= i == 0;
      valid <= 1'b1;
      data  <= words[i];
      @(posedge clk);
    end
    clear <= 1'b0;
    valid <= 1'b0;
    @(negedge clk);
    checks++;
    if (crc !== expected) begin
      errors++;
      $display("ERROR %s: crc %08x, expected %08x", name, crc, expected);
    end else begin
      $display("  %s: crc %08x", name, crc);
    end
    @(posedge clk);
  endtask

  initial begin
    int          seed;
    int unsigned words[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    valid = 1'b0;
    data  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Known vectors
    $display("known vectors");
    words = '{32'h3433_3231, 32'h3837_3635};
    run("bytes 12345678", words, 32'h9AE0_DAAF);
    words.delete();
    for (int i = 0; i < 1024; i++) words.push_back(0);
    run("4096 zero bytes", words, 32'hC71C_0011);
    words.delete();
    for (int i = 0; i < 1024; i++) words.push_back(32'hFFFF_FFFF);
    run("4096 bytes of ff", words, 32'hF154_670A);
    words.delete();
    for (int i = 0; i < 1024; i++)
    words.push_back({8'(4 * i + 3), 8'(4 * i + 2), 8'(4 * i + 1), 8'(4 * i)});
    run("4096 counting bytes", words, 32'hA291_2082);

    // Random sectors against the bytewise reference
    $display("random sectors");
    for (int s = 0; s < 8; s++) begin
      words.delete();
      for (int i = 0; i < 1024; i++) words.push_back($urandom);
      run($sformatf("random sector %0d", s), words, reference(words));
    end

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks == 12) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
