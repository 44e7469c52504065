// Descriptor queue order proof

module crz_mgr_desc_formal (
    input logic       clk,
    input logic       push,
    input logic       push_complete,
    input logic [3:0] push_seq,
    input logic       fill,
    input logic [1:0] fill_index,
    input logic       out_ready
);
  import crz_pkg::*;

  localparam int unsigned ENTRIES = 4;

  logic            rst_n = 1'b0;
  crz_desc_t       push_desc;
  crz_desc_t       fill_desc;
  logic      [1:0] push_index;
  logic            full;
  logic            out_valid;
  crz_desc_t       out_desc;

  // Mirror of what was pushed, in push order and by queue entry
  logic      [3:0] order_seq    [      8];
  logic      [2:0] push_count;
  logic      [2:0] pop_count;
  logic      [2:0] owed;
  logic      [3:0] pushed_seq   [ENTRIES];
  logic            waiting      [ENTRIES];
  logic      [2:0] entry_count  [ENTRIES];
  logic            order_waiting[      8];
  logic            order_filled [      8];

  always_comb begin
    push_desc = '0;
    push_desc.seq = SEQ_W'(push_seq);
    fill_desc = '0;
    fill_desc.seq = SEQ_W'(pushed_seq[fill_index]);
    fill_desc.has_data = 1'b1;
  end

  crz_manager_desc #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (1'b0),
      .push         (push),
      .push_complete(push_complete),
      .push_desc    (push_desc),
      .push_index   (push_index),
      .full         (full),
      .drop         (),
      .fill         (fill),
      .fill_index   (fill_index),
      .fill_desc    (fill_desc),
      .out_valid    (out_valid),
      .out_desc     (out_desc),
      .out_ready    (out_ready)
  );

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      push_count <= '0;
      pop_count  <= '0;
      for (int e = 0; e < 8; e++) begin
        order_seq[e] <= '0;
        order_waiting[e] <= 1'b0;
        order_filled[e] <= 1'b0;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        pushed_seq[e] <= '0;
        waiting[e] <= 1'b0;
        entry_count[e] <= '0;
      end
    end else begin
      if (push) begin
        order_seq[push_count] <= push_seq;
        push_count <= push_count + 3'd1;
        order_waiting[push_count] <= !push_complete;
        order_filled[push_count] <= 1'b0;
        pushed_seq[push_index] <= push_seq;
        waiting[push_index] <= !push_complete;
        entry_count[push_index] <= push_count;
      end
      if (fill) begin
        waiting[fill_index] <= 1'b0;
        order_waiting[entry_count[fill_index]] <= 1'b0;
        order_filled[entry_count[fill_index]] <= 1'b1;
      end
      if (out_valid && out_ready) pop_count <= pop_count + 3'd1;
    end
  end

  // Drive the queue the way the manager does
  always_comb begin
    if (rst_n) begin
      assume (!(push && full));
      assume (!fill || waiting[fill_index]);
      assume (!(push && fill && push_index == fill_index));
    end
  end

  // Every descriptor leaves once, in push order, and only when complete
  assign owed = push_count - pop_count;

  always_ff @(posedge clk) begin
    if (rst_n && out_valid) begin
      assert (out_desc.seq == SEQ_W'(order_seq[pop_count]));
      assert (!order_waiting[pop_count]);
      assert (out_desc.has_data == order_filled[pop_count]);
      assert (owed != 3'd0);
    end
    if (rst_n) assert (owed <= 3'(ENTRIES + 1));
    if (rst_n) cover (out_valid && out_ready && out_desc.has_data && owed == 3'(ENTRIES + 1));
  end

endmodule
