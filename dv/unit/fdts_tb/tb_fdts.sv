// FDTS unit testbench

module tb_fdts
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned SECTORS = 60;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned noiseless_checked;

  crz_cfg_if cfg (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(EQ_W)
  ) eq (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));

  crz_fdts #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .eq   (eq),
      .dec  (dec)
  );

  // One clock of stimulus as the testbench drove it
  typedef struct {
    logic valid;
    logic flush;
    logic [LANES-1:0][EQ_W-1:0] data;
    logic [LANES-1:0] erase;
    logic [LANES-1:0] bits;
    logic bits_known;
    crz_tag_t tag;
    logic signed [3:0] g[3];
  } stimulus_t;

  stimulus_t driven[$];
  logic [LANES-1:0] reference_x_last;
  logic reference_valid_last;

  always #1 clk = ~clk;

  // Decide one root bit from the eight path metrics
  function automatic bit max_metric(int r0, int r1, int r2, logic signed [3:0] g[3], bit older,
                                    bit oldest);
    int best_one = -(1 << 30);
    int best_zero = -(1 << 30);
    int a[5];
    a[0] = oldest ? 1 : -1;
    a[1] = older ? 1 : -1;
    for (int p = 0; p < 8; p++) begin
      int r[3];
      int metric = 0;
      r = '{r0, r1, r2};
      a[2] = p[2] ? 1 : -1;
      a[3] = p[1] ? 1 : -1;
      a[4] = p[0] ? 1 : -1;
      for (int t = 0; t < 3; t++) begin
        int level = 16 * (int'(g[0]) * a[t+2] + int'(g[1]) * a[t+1] + int'(g[2]) * a[t]);
        metric -= (r[t] - level) * (r[t] - level);
      end
      if (p[2]) best_one = (metric > best_one) ? metric : best_one;
      else best_zero = (metric > best_zero) ? metric : best_zero;
    end
    return best_one >= best_zero;
  endfunction

  // Compare the unit's output with the reference for the clock LATENCY back
  task automatic check_output();
    stimulus_t root;
    stimulus_t ahead;
    logic expect_valid;
    logic [LANES-1:0] expect_x;
    bit older;
    bit oldest;
    if (driven.size() < LATENCY) return;
    root = driven[driven.size()-LATENCY];
    ahead = driven[driven.size()-LATENCY+1];
    expect_valid = root.valid;
    for (int k = 0; k < LATENCY; k++) begin
      if (driven[driven.size()-LATENCY+k].flush) expect_valid = 1'b0;
    end
    expect_x = '0;
    if (expect_valid) begin
      older  = reference_valid_last ? reference_x_last[LANES-1] : 1'b0;
      oldest = reference_valid_last ? reference_x_last[LANES-2] : 1'b0;
      if (root.tag.start) begin
        older  = 1'b0;
        oldest = 1'b0;
      end
      for (int i = 0; i < LANES; i++) begin
        int r[3];
        for (int t = 0; t < 3; t++) begin
          if (i + t < LANES) r[t] = root.valid ? int'($signed(root.data[i+t])) : 0;
          else r[t] = ahead.valid ? int'($signed(ahead.data[i+t-LANES])) : 0;
        end
        expect_x[i] = max_metric(r[0], r[1], r[2], root.g, older, oldest);
        oldest = older;
        older = expect_x[i];
      end
    end
    if (dec.valid !== expect_valid) begin
      $display("ERROR cycle %0d: dec.valid %b, expected %b", cycle, dec.valid, expect_valid);
      errors++;
    end else if (expect_valid) begin
      checked++;
      if (dec.x !== expect_x) begin
        $display("ERROR cycle %0d: dec.x %b, expected %b (g %0d %0d %0d)", cycle, dec.x, expect_x,
                 root.g[0], root.g[1], root.g[2]);
        errors++;
      end
      if (dec.y !== root.data || dec.erase !== root.erase || dec.tag !== root.tag) begin
        $display("ERROR cycle %0d: sample, erase or tag misaligned", cycle);
        errors++;
      end
      // Skip the last two bits of a sector, which look ahead into zeros
      if (root.bits_known) begin
        logic [LANES-1:0] mask;
        mask = ahead.valid ? '1 : {2'b00, {(LANES - 2) {1'b1}}};
        noiseless_checked++;
        if ((dec.x & mask) !== (root.bits & mask)) begin
          $display("ERROR cycle %0d: noiseless decisions %b, written %b", cycle, dec.x, root.bits);
          errors++;
        end
      end
    end
    reference_valid_last = expect_valid;
    reference_x_last = expect_x;
  endtask

  // Drive one clock and check the outputs of the clock before it
  task automatic step(logic valid, logic start, logic flush, logic bank,
                      logic [LANES-1:0][EQ_W-1:0] data, logic [LANES-1:0] erase,
                      logic [LANES-1:0] bits, logic bits_known);
    stimulus_t s;
    @(negedge clk);
    cycle++;
    check_output();
    eq.valid = valid;
    eq.data = data;
    eq.erase = erase;
    eq.tag = '0;
    eq.tag.start = start;
    eq.tag.bank = bank;
    eq.tag.zone = ZONE_W'(bank);
    cfg.chan_rst = flush;
    s.valid = valid;
    s.flush = flush || !rst_n;
    s.data = valid ? data : '0;
    s.erase = valid ? erase : '0;
    s.bits = bits;
    s.bits_known = bits_known;
    s.tag = eq.tag;
    for (int m = 0; m < 3; m++) s.g[m] = $signed(cfg.bank[bank].target.g[m]);
    driven.push_back(s);
    if (driven.size() > 16) void'(driven.pop_front());
  endtask

  // Pick a target whose levels fit the sample width
  task automatic random_target(logic bank, bit legal);
    crz_target_t t;
    int sum;
    do begin
      for (int m = 0; m < 3; m++) t.g[m] = 4'($urandom);
      sum = 0;
      for (int m = 0; m < 3; m++) begin
        int g = int'($signed(t.g[m]));
        sum += (g < 0) ? -g : g;
      end
    end while (legal && (sum > 7 || $signed(
        t.g[0]
    ) == 0));
    cfg.bank[bank].target = t;
  endtask

  // Run one sector of the chosen kind
  task automatic run_sector(int kind, logic bank, int clocks, bit reset_inside);
    int history  [2];
    int reset_at;
    history  = '{-1, -1};
    reset_at = reset_inside ? 2 + int'($urandom_range(0, clocks - 4)) : -1;
    for (int n = 0; n < clocks; n++) begin
      logic [LANES-1:0][EQ_W-1:0] data;
      logic [LANES-1:0] erase;
      logic [LANES-1:0] bits;
      for (int i = 0; i < LANES; i++) begin
        int level;
        int noise;
        int value;
        bits[i] = 1'($urandom);
        level = 16 * (int'($signed(cfg.bank[bank].target.g[0])) * (bits[i] ? 1 : -1) +
                      int'($signed(cfg.bank[bank].target.g[1])) * history[1] +
                      int'($signed(cfg.bank[bank].target.g[2])) * history[0]);
        history[0] = history[1];
        history[1] = bits[i] ? 1 : -1;
        case (kind)
          0: value = int'($urandom_range(0, 255)) - 128;
          1: value = level;
          default: begin
            noise = int'($urandom_range(0, 48)) - 24;
            value = level + noise;
          end
        endcase
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        data[i]  = EQ_W'(value);
        erase[i] = ($urandom_range(0, 15) == 0);
      end
      step(1'b1, n == 0, n >= reset_at && n < reset_at + int'(CHAN_RESET_CLOCKS) && reset_at >= 0,
           bank, data, erase, bits, kind == 1 && reset_at < 0);
    end
  endtask

  initial begin
    int kinds[3];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fdts: LANES %0d, seed %0d", LANES, seed);
    kinds = '{0, 0, 0};
    cycle = 0;
    errors = 0;
    checked = 0;
    noiseless_checked = 0;
    eq.valid = 1'b0;
    eq.data = '0;
    eq.erase = '0;
    eq.tag = '0;
    cfg.glb = '0;
    cfg.chan_rst = 1'b0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    random_target(1'b0, 1'b1);
    random_target(1'b1, 1'b1);
    rst_n = 1'b0;
    repeat (4) step(1'b0, 1'b0, 1'b0, 1'b0, '0, '0, '0, 1'b0);
    rst_n = 1'b1;

    // Sectors of random, noiseless and noisy samples with gaps between them
    for (int s = 0; s < SECTORS; s++) begin
      int   kind;
      logic bank;
      kind = int'($urandom_range(0, 2));
      bank = 1'($urandom);
      step(1'b0, 1'b0, 1'b0, bank, '0, '0, '0, 1'b0);
      random_target(bank, kind != 0);
      repeat (GATE_GAP_MIN + $urandom_range(
          0, 6
      )) begin
        step(1'b0, 1'b0, 1'b0, bank, '0, '0, '0, 1'b0);
      end
      kinds[kind]++;
      run_sector(kind, bank, 20 + int'($urandom_range(0, 80)), s % 7 == 3);
      if (s % 10 == 9) $display("tb_fdts: %0d sectors, %0d clocks checked", s + 1, checked);
    end
    repeat (LATENCY + 8) step(1'b0, 1'b0, 1'b0, 1'b0, '0, '0, '0, 1'b0);

    $display("tb_fdts: %0d random, %0d noiseless, %0d noisy sectors", kinds[0], kinds[1], kinds[2]);
    $display("tb_fdts: %0d clocks compared, %0d noiseless clocks, %0d errors", checked,
             noiseless_checked, errors);
    if (errors == 0 && checked > 1000 && noiseless_checked > 100) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
