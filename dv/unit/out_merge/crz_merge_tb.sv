// Status merge testbench

module crz_merge_tb;
  import crz_pkg::*;

  localparam int CLOCKS = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   seed = 1;

  crz_status_if rd_status (.clk(clk));
  crz_status_if wr_status (.clk(clk));
  crz_status_if out (.clk(clk));

  crz_status_merge dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_status(rd_status),
      .wr_status(wr_status),
      .out      (out)
  );

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Statuses sent and owed, per direction (0 read, 1 write)
  crz_status_t owed[2][$];
  int sent[2] = '{0, 0};
  int taken[2] = '{0, 0};
  int last_taken = -1;
  int both_waiting = 0;
  int both_taken = 0;
  int stalled = 0;

  // Values drawn on every clock, so that plain and coverage builds see the same stimulus
  int offer_draw[2];
  crz_status_t status_draw[2];
  int ready_draw;
  int phase = 0;
  bit draining = 0;
  bit taken_now[2] = '{0, 0};

  // Drive both sources, holding a status until it is taken
  always @(negedge clk) begin
    for (int direction = 0; direction < 2; direction++) begin
      offer_draw[direction] = int'($urandom_range(0, 99));
      status_draw[direction] = crz_status_t'($bits(crz_status_t)'({$urandom(), $urandom()}));
      status_draw[direction].write = 1'(direction);
      status_draw[direction].seq = SEQ_W'(sent[direction]);
    end
    ready_draw = int'($urandom_range(0, 99));
    if (taken_now[0]) rd_status.valid = 1'b0;
    if (taken_now[1]) wr_status.valid = 1'b0;
    taken_now = '{0, 0};
    if (rst_n && !draining) begin
      if (!rd_status.valid && offer_draw[0] < 40) begin
        owed[0].push_back(status_draw[0]);
        sent[0]++;
        rd_status.valid  = 1'b1;
        rd_status.status = status_draw[0];
      end
      if (!wr_status.valid && offer_draw[1] < 40) begin
        owed[1].push_back(status_draw[1]);
        sent[1]++;
        wr_status.valid  = 1'b1;
        wr_status.status = status_draw[1];
      end
    end

    // Stall the port in long stretches, then let it run at random or at full rate
    phase = (cycle / 500) % 3;
    if (draining) out.ready = 1'b1;
    else if (phase == 0) out.ready = ready_draw < 5;
    else if (phase == 1) out.ready = ready_draw < 60;
    else out.ready = 1'b1;
  end

  // Check each clock against the merge rules
  crz_status_t held_status;
  logic held_valid = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      logic out_free;
      out_free = !out.valid || out.ready;

      // Hold a stalled status unchanged
      if (held_valid && (!out.valid || out.status != held_status)) begin
        fail("status changed or dropped while the port stalled");
      end
      held_valid  <= out.valid && !out.ready;
      held_status <= out.status;
      if (out.valid && !out.ready) stalled++;

      // Take exactly one waiting status whenever the output register is free
      if (rd_status.ready && wr_status.ready) fail("both inputs taken in one clock");
      if (rd_status.ready && !rd_status.valid) fail("read ready without a read status");
      if (wr_status.ready && !wr_status.valid) fail("write ready without a write status");
      if (out_free && (rd_status.valid || wr_status.valid) && !rd_status.ready &&
          !wr_status.ready) begin
        fail("a status waits while the output register is free");
      end
      if (!out_free && (rd_status.ready || wr_status.ready)) fail("input taken while stalled");

      // Alternate when both wait
      if (rd_status.valid && wr_status.valid) begin
        both_waiting++;
        if (out_free) begin
          int direction;
          direction = wr_status.ready ? 1 : 0;
          both_taken++;
          if (last_taken >= 0 && direction == last_taken) begin
            fail($sformatf("direction %0d taken twice in a row while both waited", direction));
          end
        end
      end
      if (rd_status.ready) last_taken = 0;
      if (wr_status.ready) last_taken = 1;

      // Release a source whose status was taken
      if (rd_status.valid && rd_status.ready) begin
        taken[0]++;
        taken_now[0] = 1'b1;
      end
      if (wr_status.valid && wr_status.ready) begin
        taken[1]++;
        taken_now[1] = 1'b1;
      end
    end
  end

  // Compare every transfer with the owed statuses of its direction, in order
  always @(posedge clk) begin
    if (rst_n && out.valid && out.ready) begin
      int direction;
      direction = int'(out.status.write);
      if (owed[direction].size() == 0) fail("status that no source sent");
      else if (out.status != owed[direction][0]) begin
        fail($sformatf(
             "%s status seq %0d out of order or changed, expected seq %0d",
             direction ? "write" : "read",
             out.status.seq,
             owed[direction][0].seq
             ));
        void'(owed[direction].pop_front());
      end else void'(owed[direction].pop_front());
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("status merge test, seed %0d, %0d clocks", seed, CLOCKS);
    rd_status.valid = 1'b0;
    rd_status.status = '0;
    wr_status.valid = 1'b0;
    wr_status.status = '0;
    out.ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int block = 0; block < CLOCKS / 10000; block++) begin
      repeat (10000) @(negedge clk);
      $display("clock %0d: %0d read and %0d write statuses taken, both waiting in %0d clocks",
               cycle, taken[0], taken[1], both_waiting);
    end

    // Drain with the port open and no new statuses
    draining = 1'b1;
    repeat (20) @(negedge clk);
    $display("sent %0d read and %0d write, owed %0d and %0d, both taken %0d, stalled %0d", sent[0],
             sent[1], owed[0].size(), owed[1].size(), both_taken, stalled);
    if (owed[0].size() != 0 || owed[1].size() != 0) fail("statuses never sent");
    if (both_taken == 0) fail("no clock took a status while both directions waited");
    if (stalled == 0) fail("the port never stalled");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #10ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
