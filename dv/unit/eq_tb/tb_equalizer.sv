// Equalizer unit testbench

module tb_equalizer
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned SECTORS = 40;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned saturated;

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(FE_W)
  ) fe (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(EQ_W)
  ) eq (
      .clk(clk)
  );
  logic [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps;

  crz_equalizer #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .fe   (fe),
      .dec  (dec),
      .eq   (eq),
      .taps (taps)
  );

  // One clock of stimulus, with the taps the reference applies to it
  typedef struct {
    logic valid;
    logic flush;
    int sample[LANES];
    logic [LANES-1:0] erase;
    crz_tag_t tag;
    int tap[EQ_TAPS];
  } stimulus_t;

  stimulus_t driven[$];
  int current_tap[EQ_TAPS];

  // Leave the clock stopped when +bench hands the run to another bench
  initial if (!$test$plusargs("bench=")) forever #1 clk = ~clk;

  // Return the sample of bit offset o relative to lane 0 of clock index n
  function automatic int sample_at(int n, int o);
    int clock_index = n + ((o >= 0) ? o / int'(LANES) : -((-o + int'(LANES) - 1) / int'(LANES)));
    int lane = o - (clock_index - n) * int'(LANES);
    if (clock_index < 0 || clock_index >= driven.size()) return 0;
    if (!driven[clock_index].valid) return 0;
    return driven[clock_index].sample[lane];
  endfunction

  // Return the taps that multiplied the sample of bit offset o
  function automatic int tap_at(int n, int o, int j);
    int clock_index = n + ((o >= 0) ? o / int'(LANES) : -((-o + int'(LANES) - 1) / int'(LANES)));
    if (clock_index < 0 || clock_index >= driven.size()) return 0;
    return driven[clock_index].tap[j];
  endfunction

  // Compare the output with the filter of the clock LATENCY back
  task automatic check_output();
    int   n;
    logic expect_valid;
    if (driven.size() < LATENCY + 1) return;
    n = driven.size() - LATENCY;
    expect_valid = driven[n].valid;
    for (int k = 0; k < LATENCY; k++) if (driven[n+k].flush) expect_valid = 1'b0;
    if (eq.valid !== expect_valid) begin
      $display("ERROR cycle %0d: eq.valid %b, expected %b", cycle, eq.valid, expect_valid);
      errors++;
      return;
    end
    if (!expect_valid) return;
    checked++;
    for (int i = 0; i < LANES; i++) begin
      longint total = 0;
      longint y;
      for (int j = 0; j < EQ_TAPS; j++) begin
        total += longint'(tap_at(n, i + 3 - j, j)) * longint'(sample_at(n, i + 3 - j));
      end
      y = (total + 64) >>> 7;
      if (y > 127 || y < -128) saturated++;
      if (y > 127) y = 127;
      if (y < -128) y = -128;
      if ($signed(eq.data[i]) != y) begin
        $display("ERROR cycle %0d lane %0d: eq.data %0d, expected %0d", cycle, i,
                 $signed(eq.data[i]), y);
        errors++;
      end
    end
    if (eq.erase !== driven[n].erase || eq.tag !== driven[n].tag) begin
      $display("ERROR cycle %0d: erase or tag misaligned", cycle);
      errors++;
    end
  endtask

  // Drive one clock and check the output of the same clock
  task automatic step(logic valid, logic start, logic flush, logic bank, bit full_scale);
    stimulus_t s;
    @(negedge clk);
    cycle++;
    check_output();
    fe.valid = valid;
    fe.tag = '0;
    fe.tag.start = start;
    fe.tag.bank = bank;
    cfg.chan_rst = flush;
    s.valid = valid;
    s.flush = flush || !rst_n;
    s.tag = fe.tag;
    for (int i = 0; i < LANES; i++) begin
      int wide_sample = int'($urandom_range(0, 255)) - 128;
      int small_sample = int'($urandom_range(0, 100)) - 50;
      int v = full_scale ? wide_sample : small_sample;
      fe.data[i]  = FE_W'(v);
      fe.erase[i] = ($urandom_range(0, 7) == 0);
      s.sample[i] = v;
    end
    s.erase = valid ? fe.erase : '0;
    if (s.flush) for (int j = 0; j < EQ_TAPS; j++) current_tap[j] = 0;
    else if (valid && start) begin
      for (int j = 0; j < EQ_TAPS; j++) current_tap[j] = int'($signed(cfg.bank[bank].eq.taps[j]));
    end
    s.tap = current_tap;
    driven.push_back(s);
  endtask

  // Pick factory taps around a main tap of about one
  task automatic random_taps(logic bank, bit wild);
    for (int j = 0; j < EQ_TAPS; j++) begin
      int wide_tap = int'($urandom_range(0, 1023)) - 512;
      int small_tap = int'($urandom_range(0, 80)) - 40;
      int main_tap = 100 + int'($urandom_range(0, 60));
      int t = wild ? wide_tap : (j == EQ_MAIN_TAP) ? main_tap : small_tap;
      cfg.bank[bank].eq.taps[j] = EQ_TAP_W'(t);
    end
  endtask

  initial begin
    if ($test$plusargs("bench=")) wait (0);

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_equalizer: LANES %0d, seed %0d", LANES, seed);
    cycle = 0;
    errors = 0;
    checked = 0;
    saturated = 0;
    for (int j = 0; j < EQ_TAPS; j++) current_tap[j] = 0;
    fe.valid = 1'b0;
    fe.data = '0;
    fe.erase = '0;
    fe.tag = '0;
    dec.valid = 1'b0;
    dec.x = '0;
    dec.y = '0;
    dec.erase = '0;
    dec.tag = '0;
    dec.restart = 1'b0;
    cfg.glb = '0;
    cfg.chan_rst = 1'b0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    rst_n = 1'b0;
    repeat (4) step(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    rst_n = 1'b1;

    // Sectors with fresh factory taps, some at full scale, some reset in the middle
    for (int s = 0; s < SECTORS; s++) begin
      logic bank;
      bit   wild;
      int   clocks;
      int   reset_at;
      int   reset_draw;
      bank = 1'($urandom);
      wild = (s % 4 == 1);
      clocks = 10 + int'($urandom_range(0, 60));
      reset_draw = 2 + int'($urandom_range(0, clocks - 4));
      reset_at = (s % 6 == 4) ? reset_draw : -1;
      step(1'b0, 1'b0, 1'b0, bank, 1'b0);
      random_taps(bank, wild);
      repeat (GATE_GAP_MIN + $urandom_range(0, 4)) step(1'b0, 1'b0, 1'b0, bank, 1'b0);
      for (int n = 0; n < clocks; n++) begin
        logic flush;
        flush = reset_at >= 0 && n >= reset_at && n < reset_at + int'(CHAN_RESET_CLOCKS);
        step(1'b1, n == 0, flush, bank, wild);
        if (n == 1 && !flush && taps !== cfg.bank[bank].eq.taps) begin
          $display("ERROR cycle %0d: taps output not loaded at sector start", cycle);
          errors++;
        end
      end
      if (s % 10 == 9) $display("tb_equalizer: %0d sectors, %0d clocks checked", s + 1, checked);
    end
    repeat (LATENCY + 4) step(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);

    $display("tb_equalizer: %0d clocks compared, %0d saturated outputs, %0d errors", checked,
             saturated, errors);
    if (errors == 0 && checked > 500 && saturated > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
