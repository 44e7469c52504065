// Gate qualification testbench

module tb_gate;
  import crz_pkg::*;

  localparam int unsigned CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic chan_rst = 1'b0;
  logic rd_pin = 1'b0;
  logic wr_pin = 1'b0;
  logic overlap_event;
  int unsigned seed;
  int errors = 0;
  int checks = 0;

  always #1 clk = ~clk;

  crz_zone_ctl_if zone (.clk(clk));
  crz_gate_if rd (.clk(clk));
  crz_gate_if wr (.clk(clk));

  crz_gate dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .chan_rst     (chan_rst),
      .rd_gate_in   (rd_pin),
      .wr_gate_in   (wr_pin),
      .zone         (zone),
      .rd           (rd),
      .wr           (wr),
      .overlap_event(overlap_event)
  );

  // Reference state, advanced on the same edges as the pins are sampled
  typedef struct {
    logic        level;
    logic        prev;
    logic        masked;
    logic        active;
    int unsigned seq;
  } side_t;

  side_t ref_rd;
  side_t ref_wr;
  logic  exp_rd_gate, exp_rd_start, exp_rd_ignore;
  logic  exp_wr_gate, exp_wr_start, exp_wr_ignore;
  crz_result_e exp_rd_result, exp_wr_result;
  logic  exp_take;
  logic  exp_bank;
  logic [ZONE_W-1:0] exp_zone;
  int    starts = 0;
  int    ignores = 0;

  // Decide one side's outcome from the pins seen one clock earlier
  task automatic decide(input side_t self, input logic other_was_high, input logic loading,
                        output logic start, output logic ignore, output crz_result_e result);
    logic rise = self.level && !self.prev && !self.masked;
    start  = 1'b0;
    ignore = 1'b0;
    result = RESULT_GATE_OVERLAP;
    if (rise) begin
      if (other_was_high) ignore = 1'b1;
      else if (loading) begin
        ignore = 1'b1;
        result = RESULT_ZONE_NOT_READY;
      end else start = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    logic rd_start, rd_ignore, wr_start, wr_ignore;
    crz_result_e rd_result, wr_result;
    if (!rst_n || chan_rst) begin
      exp_rd_gate = 1'b0;
      exp_rd_start = 1'b0;
      exp_rd_ignore = 1'b0;
      exp_wr_gate = 1'b0;
      exp_wr_start = 1'b0;
      exp_wr_ignore = 1'b0;
      ref_rd.active = 1'b0;
      ref_wr.active = 1'b0;
      ref_rd.masked = 1'b1;
      ref_wr.masked = 1'b1;
      if (!rst_n) begin
        ref_rd.seq = 0;
        ref_wr.seq = 0;
      end
      ref_rd.prev = ref_rd.level;
      ref_wr.prev = ref_wr.level;
      ref_rd.level = rd_pin;
      ref_wr.level = wr_pin;
      exp_take = 1'b0;
    end else begin
      // The read gate wins a tie, so the write side sees a read gate that is high now
      decide(ref_rd, ref_wr.level && ref_wr.prev, zone.pending_loading, rd_start, rd_ignore,
             rd_result);
      decide(ref_wr, ref_rd.level, zone.pending_loading, wr_start, wr_ignore, wr_result);
      exp_take = rd_start || wr_start;
      if (zone.take !== exp_take) begin
        $display("ERROR: t=%0t take %0b expected %0b", $time, zone.take, exp_take);
        errors++;
      end
      exp_bank = zone.pending_valid ? !zone.active_bank : zone.active_bank;
      exp_zone = zone.pending_valid ? zone.pending_zone : zone.active_zone;
      exp_rd_gate = rd_start || (ref_rd.active && ref_rd.level);
      exp_wr_gate = wr_start || (ref_wr.active && ref_wr.level);
      exp_rd_start = rd_start;
      exp_wr_start = wr_start;
      exp_rd_ignore = rd_ignore;
      exp_wr_ignore = wr_ignore;
      exp_rd_result = rd_result;
      exp_wr_result = wr_result;
      ref_rd.active = exp_rd_gate;
      ref_wr.active = exp_wr_gate;
      ref_rd.masked = ref_rd.masked && ref_rd.level;
      ref_wr.masked = ref_wr.masked && ref_wr.level;
      ref_rd.prev = ref_rd.level;
      ref_wr.prev = ref_wr.level;
      ref_rd.level = rd_pin;
      ref_wr.level = wr_pin;
    end
  end

  // Compare the registered outputs just after each decision
  logic checkable = 1'b0;

  always @(posedge clk) checkable <= rst_n && !chan_rst;

  always @(negedge clk) begin
    if (checkable) begin
      checks++;
      if (rd.gate !== exp_rd_gate || rd.start !== exp_rd_start || rd.ignore !== exp_rd_ignore ||
          wr.gate !== exp_wr_gate || wr.start !== exp_wr_start || wr.ignore !== exp_wr_ignore) begin
        $display("ERROR: t=%0t read gate/start/ignore %0b%0b%0b expected %0b%0b%0b", $time,
                 rd.gate, rd.start, rd.ignore, exp_rd_gate, exp_rd_start, exp_rd_ignore);
        $display("       write gate/start/ignore %0b%0b%0b expected %0b%0b%0b", wr.gate,
                 wr.start, wr.ignore, exp_wr_gate, exp_wr_start, exp_wr_ignore);
        errors++;
      end
      if (rd.ignore && rd.ignore_result !== exp_rd_result) begin
        $display("ERROR: t=%0t read ignore result %0d expected %0d", $time, rd.ignore_result,
                 exp_rd_result);
        errors++;
      end
      if (wr.ignore && wr.ignore_result !== exp_wr_result) begin
        $display("ERROR: t=%0t write ignore result %0d expected %0d", $time, wr.ignore_result,
                 exp_wr_result);
        errors++;
      end
      if ((rd.start || rd.ignore) && (rd.tag.bank !== exp_bank || rd.tag.zone !== exp_zone ||
                                      !rd.tag.start || rd.seq !== SEQ_W'(ref_rd.seq))) begin
        $display("ERROR: t=%0t read tag bank %0b zone %0d seq %0d expected %0b %0d %0d", $time,
                 rd.tag.bank, rd.tag.zone, rd.seq, exp_bank, exp_zone, ref_rd.seq);
        errors++;
      end
      if ((wr.start || wr.ignore) && (wr.tag.bank !== exp_bank || wr.tag.zone !== exp_zone ||
                                      wr.tag.retry !== RETRY_NORMAL ||
                                      wr.seq !== SEQ_W'(ref_wr.seq))) begin
        $display("ERROR: t=%0t write tag or sequence number wrong", $time);
        errors++;
      end
      if (rd.start || rd.ignore) ref_rd.seq++;
      if (wr.start || wr.ignore) ref_wr.seq++;
      if (rd.start || wr.start) starts++;
      if (rd.ignore || wr.ignore) ignores++;
    end
  end

  // Random pins, zone state and resets
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_gate: seed %0d", seed);
    zone.active_bank = 1'b0;
    zone.active_zone = '0;
    zone.pending_valid = 1'b0;
    zone.pending_zone = '0;
    zone.pending_loading = 1'b0;
    zone.retry = RETRY_NORMAL;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(99) < 3) rd_pin = !rd_pin;
      if ($urandom_range(99) < 2) wr_pin = !wr_pin;
      if ($urandom_range(99) < 5) begin
        zone.pending_valid = $urandom_range(1);
        zone.pending_loading = ($urandom_range(9) == 0);
        zone.active_bank = $urandom_range(1);
        zone.active_zone = ZONE_W'($urandom_range(15));
        zone.pending_zone = ZONE_W'($urandom_range(15));
        zone.retry = crz_retry_e'($urandom_range(4));
      end
      if ($urandom_range(2999) == 0) begin
        chan_rst = 1'b1;
        repeat (CHAN_RESET_CLOCKS) @(negedge clk);
        chan_rst = 1'b0;
      end
      if ($urandom_range(9999) == 0) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("tb_gate: %0d checks, %0d starts, %0d ignored gates", checks, starts, ignores);
    if (starts < 50 || ignores < 10) begin
      $display("ERROR: too few gate events to be meaningful");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
