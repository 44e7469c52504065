// Soft detector testbench

module crz_sd_tb
  import crz_pkg::*;
#(
    parameter int unsigned LANES  = 8,
    parameter bit          LIVE   = 1,
    parameter bit          REPLAY = 0
);

  localparam int unsigned SECTORS = 4;
  localparam int unsigned PARAM_BYTES = 36;
  localparam int unsigned FRAME_ROWS = (FRAME_BITS + LANES - 1) / LANES;
  localparam int unsigned LLR_ROWS = (DATA_BITS + LANES - 1) / LANES;
  localparam logic [23:0] MARK_B_TAIL_NRZ = 24'hADFD9C;

  import "DPI-C" function void crz_model_sova_sector_image(
    input byte y[FRAME_BITS],
    input byte unsigned erase[FRAME_BITS],
    input byte apriori[FRAME_BITS],
    input int replay,
    input byte unsigned image[PARAM_BYTES],
    output byte llr[DATA_BITS]
  );

  // Kinds of sector
  typedef enum int {
    KIND_IDEAL    = 0,
    KIND_NOISY    = 1,
    KIND_ERASED   = 2,
    KIND_INVERTED = 3
  } kind_e;

  function automatic bit noiseless(input kind_e kind);
    return kind == KIND_IDEAL || kind == KIND_INVERTED;
  endfunction

  logic clk = 1'b0;
  logic rst_n;
  int seed;
  int errors;
  longint unsigned cycle;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : '0;

  crz_cfg_if cfg (.clk(clk));
  crz_frame_if #(.LANES(LANES)) live (.clk(clk));
  crz_frame_if #(.LANES(LANES)) replay (.clk(clk));
  crz_llr_if #(.LANES(LANES)) live_llr (.clk(clk));
  crz_llr_if #(.LANES(LANES)) replay_llr (.clk(clk));

  crz_soft_detector #(
      .LANES (LANES),
      .LIVE  (LIVE),
      .REPLAY(REPLAY)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .live      (live),
      .replay    (replay),
      .live_llr  (live_llr),
      .replay_llr(replay_llr)
  );

  // Sector store, index 0 live and 1 replay
  byte          sec_y        [2] [SECTORS] [ FRAME_BITS];
  byte unsigned sec_erase    [2] [SECTORS] [ FRAME_BITS];
  byte          sec_apriori  [2] [SECTORS] [ FRAME_BITS];
  byte unsigned sec_code     [2] [SECTORS] [  DATA_BITS];
  byte          sec_expect   [2] [SECTORS] [  DATA_BITS];
  byte unsigned sec_image    [2] [SECTORS] [PARAM_BYTES];
  kind_e        sec_kind     [2] [SECTORS];
  bit           sec_aborted  [2] [SECTORS];
  crz_ctx_t     sec_ctx      [2] [SECTORS];
  int           sec_count    [2];
  longint       sec_frame_end[2] [SECTORS];

  // Gaussian sample
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1, 1 << 30))) / real'(1 << 30);
    u2 = (real'($urandom_range(0, 1 << 30))) / real'(1 << 30);
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Draw parameters for a sector
  function automatic void make_param(input kind_e kind, output crz_ctx_t ctx,
                                     output byte unsigned image[PARAM_BYTES]);
    int g[3];
    ctx = '0;
    if (noiseless(kind)) begin
      g = '{2, 3, 1};
    end else begin
      do begin
        g[0] = $urandom_range(1, 4);
        g[1] = $urandom_range(0, 4);
        g[2] = int'($urandom_range(0, 4)) - 2;
      end while (g[0] + g[1] + (g[2] < 0 ? -g[2] : g[2]) > 7);
    end
    for (int i = 0; i < 3; i++) begin
      ctx.target.g[i] = TARGET_W'(g[i]);
      image[i] = byte'(g[i]);
    end
    for (int p = 0; p < NP_PATTERNS; p++) begin
      int tap0;
      int tap1;
      int weight;
      int bias;
      if (noiseless(kind)) begin
        tap0   = 0;
        tap1   = 0;
        weight = 64;
        bias   = 0;
      end else begin
        tap0   = int'($urandom_range(0, 100)) - 50;
        tap1   = int'($urandom_range(0, 60)) - 30;
        weight = $urandom_range(8, 255);
        bias   = $urandom_range(0, 60);
        if ($urandom_range(0, 9) == 0) begin
          tap0 = $urandom_range(0, 1) ? 127 : -128;
        end
      end
      ctx.sd.np[p].taps[0] = NP_TAP_W'(tap0);
      ctx.sd.np[p].taps[1] = NP_TAP_W'(tap1);
      ctx.sd.np[p].weight = NP_WEIGHT_W'(weight);
      ctx.sd.np[p].bias = NP_BIAS_W'(bias);
      image[3+4*p] = byte'(tap0);
      image[4+4*p] = byte'(tap1);
      image[5+4*p] = byte'(weight);
      image[6+4*p] = byte'(bias);
    end
    ctx.sd.llr_shift = noiseless(kind) ? 4'd4 : 4'($urandom_range(0, 15));
    image[3+4*NP_PATTERNS] = byte'(ctx.sd.llr_shift);
    ctx.seq = SEQ_W'($urandom);
  endfunction

  // Build one sector and its expected LLRs
  task automatic make_sector(input int src, input kind_e kind);
    int index;
    bit x[FRAME_BITS];
    bit prev2;
    bit prev1;
    real sigma;
    byte y_frame[FRAME_BITS];
    byte unsigned erase_frame[FRAME_BITS];
    byte apriori_frame[FRAME_BITS];
    byte unsigned image[PARAM_BYTES];
    byte expect_llr[DATA_BITS];
    crz_ctx_t ctx;

    index = sec_count[src];
    sec_count[src]++;
    make_param(kind, ctx, image);

    // Choose NRZ bits: mark tail, data, postamble
    for (int f = 0; f < FRAME_LEAD; f++) begin
      x[f] = MARK_B_TAIL_NRZ[FRAME_LEAD-1-f];
    end
    for (int f = FRAME_LEAD; f < FRAME_LEAD + DATA_BITS; f++) begin
      x[f] = 1'($urandom_range(0, 1));
    end
    for (int f = FRAME_LEAD + DATA_BITS; f < FRAME_BITS; f++) begin
      x[f] = x[f-1] ^ 1'((f - FRAME_LEAD - DATA_BITS) % 2);
    end
    for (int k = 0; k < DATA_BITS; k++) begin
      sec_code[src][index][k] = byte'(x[FRAME_LEAD+k] ^ x[FRAME_LEAD+k-1]);
    end

    // Read the other polarity: same code bits, every NRZ bit inverted
    if (kind == KIND_INVERTED) begin
      for (int f = 0; f < FRAME_BITS; f++) begin
        x[f] = !x[f];
      end
    end

    // Form samples on the target
    sigma = noiseless(kind) ? 0.0 : 6.0 + real'($urandom_range(0, 14));
    prev2 = kind != KIND_INVERTED;
    prev1 = kind != KIND_INVERTED;
    for (int f = 0; f < FRAME_BITS; f++) begin
      int level;
      int sample;
      level = 16 * (int'($signed(ctx.target.g[0])) * (x[f] ? 1 : -1) + int'($signed(ctx.target.g[1])
                    ) * (prev1 ? 1 : -1) + int'($signed(ctx.target.g[2])) * (prev2 ? 1 : -1));
      sample = level + int'($floor(sigma * gauss() + 0.5));
      if (sample > 127) sample = 127;
      if (sample < -128) sample = -128;
      y_frame[f] = byte'(sample);
      erase_frame[f] = 0;
      apriori_frame[f] = (src == 1 && !zero_apriori) ? byte'(int'($urandom_range(0, 63)) - 32) : 8'sd0;
      prev2 = prev1;
      prev1 = x[f];
    end

    // Erase spans, including both frame edges and a 128-bit burst
    if (kind == KIND_ERASED) begin
      int starts [5];
      int lengths[5];
      starts = '{
          0,
          $urandom_range(100, 20000),
          $urandom_range(20000, 38000),
          FRAME_BITS - 40,
          $urandom_range(200, 38000)
      };
      lengths = '{$urandom_range(1, 40), 160, $urandom_range(1, 30), 40, 1};
      for (int i = 0; i < 5; i++) begin
        for (int f = starts[i]; f < starts[i] + lengths[i] && f < FRAME_BITS; f++) begin
          erase_frame[f] = 1;
          y_frame[f] = byte'($urandom_range(0, 255));
        end
      end
    end

    // A replay with zero a-priori input must give the LLRs of the live pass
    crz_model_sova_sector_image(y_frame, erase_frame, apriori_frame, zero_apriori ? 0 : src, image,
                                expect_llr);

    sec_y[src][index] = y_frame;
    sec_erase[src][index] = erase_frame;
    sec_apriori[src][index] = apriori_frame;
    sec_expect[src][index] = expect_llr;
    sec_image[src][index] = image;
    sec_kind[src][index] = kind;
    sec_ctx[src][index] = ctx;
    $display("[%0t] source %0d sector %0d: kind %0d, llr_shift %0d", $time, src, index, kind,
             ctx.sd.llr_shift);
  endtask

  // Queue a live sector again on the replay source, with zero a-priori input
  task automatic copy_live_sector(input int index);
    int copy;
    copy = sec_count[1];
    sec_count[1]++;
    sec_y[1][copy] = sec_y[0][index];
    sec_erase[1][copy] = sec_erase[0][index];
    foreach (sec_apriori[1][copy][f]) sec_apriori[1][copy][f] = 8'sd0;
    sec_code[1][copy] = sec_code[0][index];
    sec_expect[1][copy] = sec_expect[0][index];
    sec_image[1][copy] = sec_image[0][index];
    sec_kind[1][copy] = sec_kind[0][index];
    sec_ctx[1][copy] = sec_ctx[0][index];
    $display("[%0t] source 1 sector %0d: live sector %0d again, zero a-priori input", $time, copy,
             index);
  endtask

  // Drive frames of one source
  task automatic drive_frame(input int src, input int index, input int gaps, input int abort_row);
    bit accepted;
    for (int row = 0; row < FRAME_ROWS; row++) begin
      logic [LANES-1:0][EQ_W-1:0] y;
      logic [LANES-1:0] erase;
      logic [LANES-1:0][LLR_W-1:0] apriori;
      for (int lane = 0; lane < LANES; lane++) begin
        int f;
        f = row * LANES + lane;
        y[lane] = (f < FRAME_BITS) ? sec_y[src][index][f] : 8'h00;
        erase[lane] = (f < FRAME_BITS) ? sec_erase[src][index][f][0] : 1'b0;
        apriori[lane] = (f < FRAME_BITS) ? LLR_W'(sec_apriori[src][index][f]) : '0;
      end
      while (gaps > 0 && $urandom_range(
          0, 99
      ) < gaps) begin
        set_frame(src, 1'b0, 1'b0, 1'b0, '0, '0, '0, '0, '0);
        @(posedge clk);
      end
      if (row == abort_row) begin
        cfg.chan_rst <= 1'b1;
        sec_aborted[src][index] = 1'b1;
        $display("[%0t] source %0d sector %0d: channel reset at row %0d", $time, src, index, row);
      end
      if (row == abort_row + CHAN_RESET_CLOCKS) begin
        cfg.chan_rst <= 1'b0;
      end
      set_frame(src, 1'b1, row == 0, row == FRAME_ROWS - 1, y, erase, apriori, 2'(index + 1),
                sec_ctx[src][index]);
      do begin
        @(negedge clk);
        accepted = (src == 0) || replay.ready;
        @(posedge clk);
      end while (!accepted);
      if (row == FRAME_ROWS - 1) begin
        sec_frame_end[src][index] = longint'(cycle);
      end
    end
    set_frame(src, 1'b0, 1'b0, 1'b0, '0, '0, '0, '0, '0);
  endtask

  task automatic set_frame(input int src, input logic valid, input logic first, input logic last,
                           input logic [LANES-1:0][EQ_W-1:0] y, input logic [LANES-1:0] erase,
                           input logic [LANES-1:0][LLR_W-1:0] apriori, input logic [1:0] slot,
                           input crz_ctx_t ctx);
    if (src == 0) begin
      live.valid <= valid;
      live.first <= first;
      live.last <= last;
      live.y <= y;
      live.erase <= erase;
      live.apriori <= apriori;
      live.llr_slot <= slot;
      live.ctx <= ctx;
    end else begin
      replay.valid <= valid;
      replay.first <= first;
      replay.last <= last;
      replay.y <= y;
      replay.erase <= erase;
      replay.apriori <= apriori;
      replay.llr_slot <= slot;
      replay.ctx <= ctx;
    end
  endtask

  // Compare the output of one source
  int     mon_sector   [2];
  int     mon_bit      [2];
  bit     mon_active   [2];
  int     mon_done     [2];
  longint worst_latency[2];

  task automatic check_row(input int src, input logic first, input logic last,
                           input logic [LANES-1:0][LLR_W-1:0] llr, input logic [1:0] slot);
    int index;
    if (first) begin
      while (mon_sector[src] < sec_count[src] && sec_aborted[src][mon_sector[src]]) begin
        mon_sector[src]++;
      end
      mon_active[src] = 1'b1;
      mon_bit[src] = 0;
    end
    if (!mon_active[src]) begin
      return;
    end
    index = mon_sector[src];
    if (sec_aborted[src][index]) begin
      return;
    end
    if (slot != 2'(index + 1)) begin
      $display("ERROR source %0d sector %0d: llr_slot %0d, expected %0d", src, index, slot,
               2'(index + 1));
      errors++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int bit_index;
      int expected;
      int got;
      bit_index = mon_bit[src] + lane;
      got = int'($signed(llr[lane]));
      expected = (bit_index < DATA_BITS) ? int'(sec_expect[src][index][bit_index]) : 0;
      if (got != expected) begin
        if (errors < 20) begin
          $display("ERROR source %0d sector %0d bit %0d (window %0d): got %0d, expected %0d", src,
                   index, bit_index, bit_index / 128, got, expected);
        end
        errors++;
      end
      if (bit_index < DATA_BITS && noiseless(sec_kind[src][index])) begin
        if ((sec_code[src][index][bit_index] == 0) != (got > 0)) begin
          if (errors < 20) begin
            $display("ERROR source %0d sector %0d bit %0d: LLR %0d against code bit %0d", src,
                     index, bit_index, got, sec_code[src][index][bit_index]);
          end
          errors++;
        end
      end
    end
    mon_bit[src] += LANES;
    if (last) begin
      longint latency;
      latency = longint'(cycle) - sec_frame_end[src][index];
      if (mon_bit[src] != LLR_ROWS * LANES) begin
        $display("ERROR source %0d sector %0d: last after %0d LLRs", src, index, mon_bit[src]);
        errors++;
      end
      if (latency > worst_latency[src]) begin
        worst_latency[src] = latency;
      end
      $display("[%0t] source %0d sector %0d: %0d LLRs checked, %0d clocks after the frame", $time,
               src, index, DATA_BITS, latency);
      mon_active[src] = 1'b0;
      mon_sector[src]++;
      mon_done[src]++;
    end else if (mon_bit[src] >= LLR_ROWS * LANES) begin
      $display("ERROR source %0d sector %0d: no last", src, index);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !cfg.chan_rst) begin
      if (live_llr.valid) begin
        check_row(0, live_llr.first, live_llr.last, live_llr.llr, live_llr.llr_slot);
      end
      if (replay_llr.valid) begin
        check_row(1, replay_llr.first, replay_llr.last, replay_llr.llr, replay_llr.llr_slot);
      end
    end else begin
      mon_active[0] = 1'b0;
      mon_active[1] = 1'b0;
    end
  end

  // Stimulus per source
  int live_sectors;
  int replay_sectors;
  int abort_sector;
  bit zero_apriori;

  task automatic run_source(input int src, input int count);
    for (int i = 0; i < count; i++) begin
      int gaps;
      int abort_row;
      gaps = (src == 1) ? 15 : 0;
      abort_row = (src == 0 && i == abort_sector) ? FRAME_ROWS / 2 : -100;
      drive_frame(src, i, gaps, abort_row);
      repeat ((src == 0) ? $urandom_range(8, 30) : $urandom_range(0, 50)) @(posedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    live_sectors = LIVE ? 4 : 0;
    replay_sectors = REPLAY ? 3 : 0;
    abort_sector = -1;
    if ($test$plusargs("abort")) begin
      abort_sector = 1;
      live_sectors = 3;
    end
    zero_apriori = $test$plusargs("zero_apriori");
    if (zero_apriori && REPLAY) replay_sectors = 4;
    sec_count = '{0, 0};
    mon_sector = '{0, 0};
    mon_done = '{0, 0};
    mon_active = '{0, 0};
    worst_latency = '{0, 0};
    sec_aborted = '{default: '0};

    cfg.bank = '{default: '0};
    cfg.glb = '0;
    cfg.chan_rst = 1'b0;
    set_frame(0, 1'b0, 1'b0, 1'b0, '0, '0, '0, '0, '0);
    set_frame(1, 1'b0, 1'b0, 1'b0, '0, '0, '0, '0, '0);
    rst_n = 1'b0;

    // Prepare sectors
    $display("crz_sd_tb: LANES %0d LIVE %0d REPLAY %0d seed %0d", LANES, LIVE, REPLAY, seed);
    for (int i = 0; i < live_sectors; i++) begin
      kind_e kind;
      case (i)
        0: kind = KIND_IDEAL;
        1: kind = KIND_NOISY;
        2: kind = KIND_ERASED;
        default: kind = KIND_INVERTED;
      endcase
      make_sector(0, kind);
    end
    for (int i = 0; i < replay_sectors; i++) begin
      if (!zero_apriori) make_sector(1, (i == 0) ? KIND_ERASED : KIND_NOISY);
      else if (LIVE) copy_live_sector(i);
      else make_sector(1, kind_e'(i));
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Run both sources at once
    fork
      run_source(0, live_sectors);
      begin
        repeat (LIVE ? 300 : 0) @(posedge clk);
        run_source(1, replay_sectors);
      end
    join

    // Wait for the last LLRs
    begin
      int expected_live;
      int timeout;
      expected_live = live_sectors - ((abort_sector >= 0) ? 1 : 0);
      timeout = 0;
      while ((mon_done[0] < expected_live || mon_done[1] < replay_sectors) && timeout < 2000) begin
        @(posedge clk);
        timeout++;
      end
      if (mon_done[0] != expected_live || mon_done[1] != replay_sectors) begin
        $display("ERROR: %0d of %0d live and %0d of %0d replay sectors came out", mon_done[0],
                 expected_live, mon_done[1], replay_sectors);
        errors++;
      end
    end
    $display("worst latency: live %0d, replay %0d clocks", worst_latency[0], worst_latency[1]);
    if (zero_apriori) begin
      $display("zero a-priori: %0d replay sectors checked against the live pass", mon_done[1]);
      if (!REPLAY || mon_done[1] != 4) begin
        $display("ERROR: the zero a-priori run needs four replay sectors");
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
