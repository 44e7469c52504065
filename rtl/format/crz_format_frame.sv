// Sector framing delay line

module crz_format_frame #(
    parameter int unsigned LANES   = 8,
    parameter int unsigned DEPTH   = 44,
    parameter int unsigned ENTRY_W = 4
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       clear,
    input  logic                                                       in_valid,
    input  logic              [          LANES-1:0][crz_pkg::EQ_W-1:0] in_y,
    input  logic              [          LANES-1:0]                    in_erase,
    input  logic                                                       push,
    input  logic              [$clog2(DEPTH+1)-1:0]                    push_wait,
    input  logic              [  $clog2(LANES)-1:0]                    push_shift,
    input  logic              [ crz_pkg::POS_W-1:0]                    push_count,
    input  logic              [                1:0]                    push_slot,
    input  crz_pkg::crz_ctx_t                                          push_ctx,
    input  logic              [        ENTRY_W-1:0]                    push_entry,
    input  logic                                                       shorten,
    input  logic              [ crz_pkg::POS_W-1:0]                    shorten_count,
           crz_frame_if.src                                            frame,
    output logic              [ crz_pkg::POS_W-1:0]                    out_fbase,
    output logic                                                       out_full,
    output logic              [        ENTRY_W-1:0]                    out_entry
);
  import crz_pkg::*;

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_W = LANES * (EQ_W + 1);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WAIT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic               valid;
    logic [WAIT_W-1:0]  wait_clocks;
    logic [LANE_W-1:0]  shift;
    logic [POS_W-1:0]   count;
    logic [1:0]         slot;
    crz_ctx_t           ctx;
    logic [ENTRY_W-1:0] entry;
  } frame_entry_t;

  logic         [ADDR_W-1:0]           ring_addr;
  logic         [WORD_W-1:0]           ring_wdata;
  logic         [WORD_W-1:0]           ring_rdata;
  logic         [WORD_W-1:0]           prev_word;

  logic         [ LANES-1:0][EQ_W-1:0] cur_y;
  logic         [ LANES-1:0]           cur_erase;
  logic         [ LANES-1:0][EQ_W-1:0] old_y;
  logic         [ LANES-1:0]           old_erase;

  frame_entry_t [       1:0]           queue;
  frame_entry_t [       1:0]           queue_next;
  frame_entry_t                        pushed;
  logic                                running;
  logic         [ POS_W-1:0]           sent;
  logic         [ POS_W-1:0]           remaining;
  logic                                start_now;
  logic                                active;
  logic                                last_word;

  logic         [ LANES-1:0][EQ_W-1:0] word_y;
  logic         [ LANES-1:0]           word_erase;

  // Delay the samples by a fixed ring
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      ring_wdata[i*(EQ_W+1)+:EQ_W+1] = {in_erase[i] & in_valid, in_y[i]};
    end
  end

  crz_ram_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(WORD_W)
  ) u_ring (
      .clk  (clk),
      .re   (1'b1),
      .raddr(ring_addr),
      .rdata(ring_rdata),
      .we   (1'b1),
      .waddr(ring_addr),
      .wdata(ring_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_addr <= '0;
      prev_word <= '0;
    end else begin
      ring_addr <= (ring_addr == ADDR_W'(DEPTH - 1)) ? '0 : ring_addr + ADDR_W'(1);
      prev_word <= ring_rdata;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      {cur_erase[i], cur_y[i]} = ring_rdata[i*(EQ_W+1)+:EQ_W+1];
      {old_erase[i], old_y[i]} = prev_word[i*(EQ_W+1)+:EQ_W+1];
    end
  end

  // Queue the granted frames
  always_comb begin
    pushed.valid = 1'b1;
    pushed.wait_clocks = push_wait;
    pushed.shift = push_shift;
    pushed.count = push_count;
    pushed.slot = push_slot;
    pushed.ctx = push_ctx;
    pushed.entry = push_entry;
  end

  assign start_now = !running && queue[0].valid && (queue[0].wait_clocks == '0);
  assign active = running || start_now;
  assign remaining = queue[0].count - sent;
  assign last_word = active && (remaining <= POS_W'(LANES));

  // Count down, cut, pop and push
  always_comb begin
    queue_next = queue;
    for (int e = 0; e < 2; e++) begin
      if (queue[e].valid && queue[e].wait_clocks != '0) begin
        queue_next[e].wait_clocks = queue[e].wait_clocks - WAIT_W'(1);
      end
    end

    if (shorten) begin
      if (queue[1].valid) queue_next[1].count = shorten_count;
      else queue_next[0].count = shorten_count;
    end

    if (last_word) begin
      queue_next[0] = queue_next[1];
      queue_next[1] = '0;
    end

    if (push) begin
      if (!queue_next[0].valid) queue_next[0] = pushed;
      else queue_next[1] = pushed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue <= '0;
      running <= 1'b0;
      sent <= '0;
    end else begin
      queue <= queue_next;
      if (active) begin
        running <= !last_word;
        sent <= last_word ? '0 : sent + POS_W'(LANES);
      end
    end
  end

  // Realign so lane 0 holds the first frame bit
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (32'(queue[0].shift) + 32'(i) < 32'(LANES)) begin
        word_y[i] = old_y[32'(queue[0].shift)+i];
        word_erase[i] = old_erase[32'(queue[0].shift)+i];
      end else begin
        word_y[i] = cur_y[32'(queue[0].shift)+i-LANES];
        word_erase[i] = cur_erase[32'(queue[0].shift)+i-LANES];
      end
      if (POS_W'(i) >= remaining) begin
        word_y[i] = '0;
        word_erase[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      frame.valid <= 1'b0;
      frame.first <= 1'b0;
      frame.last <= 1'b0;
      frame.y <= '0;
      frame.erase <= '0;
      frame.llr_slot <= '0;
      frame.ctx <= '0;
      out_fbase <= '0;
      out_full <= 1'b0;
      out_entry <= '0;
    end else begin
      frame.valid <= active;
      frame.first <= start_now;
      frame.last <= last_word;
      frame.y <= active ? word_y : '0;
      frame.erase <= active ? word_erase : '0;
      if (active) begin
        frame.llr_slot <= queue[0].slot;
        frame.ctx <= queue[0].ctx;
        out_fbase <= sent;
        out_full <= queue[0].count == POS_W'(FRAME_BITS);
        out_entry <= queue[0].entry;
      end
    end
  end

  assign frame.apriori = '0;

endmodule
