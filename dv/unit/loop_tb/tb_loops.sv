// Gain and timing loop testbench

module tb_loops
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
);

  localparam int unsigned CLOCKS = 3000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned loads;
  int unsigned frozen_starts;
  int unsigned flushes;

  crz_cfg_if cfg (.clk(clk));
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_if acq (.clk(clk));
  logic [GAIN_CODE_W-1:0] gain_code;
  logic [PHASE_CODE_W-1:0] phase_code;
  logic signed [FREQ_W-1:0] freq;

  logic [GAIN_CODE_W-1:0] expect_gain;
  logic signed [FREQ_W-1:0] expect_freq;

  crz_gain_loop #(
      .LANES(LANES)
  ) u_gain (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .dec      (dec),
      .acq      (acq),
      .gain_code(gain_code)
  );

  crz_timing_loop #(
      .LANES(LANES)
  ) u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .dec       (dec),
      .acq       (acq),
      .phase_code(phase_code),
      .freq      (freq)
  );

  always #1 clk = ~clk;

  // Check the codes, then drive the next clock and update the reference
  task automatic step(bit in_sector, bit start);
    bit flush;
    @(negedge clk);
    if (gain_code !== expect_gain || freq !== expect_freq || phase_code !== '0) begin
      $display("ERROR cycle %0d: gain %0d/%0d freq %0d/%0d phase %0d", cycle, gain_code,
               expect_gain, freq, expect_freq, phase_code);
      errors++;
    end
    cycle++;
    rst_n = (cycle > 3);
    flush = !rst_n || ($urandom_range(0, 400) == 0);
    cfg.chan_rst = rst_n && flush;
    dec.valid = in_sector;
    dec.tag = '0;
    dec.tag.start = start;
    dec.tag.bank = 1'($urandom);
    dec.tag.retry = ($urandom_range(0, 3) == 0) ? RETRY_FROZEN : crz_retry_e'($urandom_range(0, 2));
    dec.x = LANES'($urandom);
    dec.y = '0;
    for (int i = 0; i < LANES; i++) dec.y[i] = EQ_W'($urandom);
    dec.erase = LANES'($urandom);
    acq.preamble = ($urandom_range(0, 50) == 0);
    acq.sync = ($urandom_range(0, 50) == 0);
    acq.sector_end = ($urandom_range(0, 50) == 0);
    if ($urandom_range(0, 20) == 0) begin
      cfg.bank[1'($urandom)].gain.gain_default   = GAIN_CODE_W'($urandom);
      cfg.bank[1'($urandom)].timing.freq_default = FREQ_W'($urandom);
    end
    if (flush) begin
      expect_gain = GAIN_CODE_NOMINAL;
      expect_freq = '0;
      flushes++;
    end else if (dec.valid && dec.tag.start) begin
      if (dec.tag.retry == RETRY_FROZEN) begin
        frozen_starts++;
      end else begin
        expect_gain = cfg.bank[dec.tag.bank].gain.gain_default;
        expect_freq = cfg.bank[dec.tag.bank].timing.freq_default;
        loads++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_loops: LANES %0d, seed %0d", LANES, seed);
    cycle = 0;
    errors = 0;
    loads = 0;
    frozen_starts = 0;
    flushes = 0;
    rst_n = 1'b0;
    expect_gain = GAIN_CODE_NOMINAL;
    expect_freq = '0;
    cfg.glb = '0;
    cfg.chan_rst = 1'b0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    dec.valid = 1'b0;
    dec.x = '0;
    dec.y = '0;
    dec.erase = '0;
    dec.tag = '0;
    acq.preamble = 1'b0;
    acq.sync = 1'b0;
    acq.sector_end = 1'b0;

    // Short sectors with gaps, random retry modes and occasional channel resets
    while (cycle < CLOCKS) begin
      int length;
      length = 5 + int'($urandom_range(0, 40));
      repeat (GATE_GAP_MIN + $urandom_range(0, 4)) step(0, 0);
      for (int n = 0; n < length; n++) step(1, n == 0);
      if (cycle % 500 < 50) $display("tb_loops: %0d clocks, %0d loads", cycle, loads);
    end
    step(0, 0);

    $display("tb_loops: %0d loads, %0d frozen starts, %0d resets, %0d errors", loads,
             frozen_starts, flushes, errors);
    if (errors == 0 && loads > 10 && frozen_starts > 5 && flushes > 3) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
