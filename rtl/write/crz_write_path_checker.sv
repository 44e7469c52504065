// Write path checker

module crz_write_path_checker
  import crz_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    chan_rst,
    input logic                    tvalid,
    input logic                    tready,
    input logic        [AXI_W-1:0] tdata,
    input logic                    tlast,
    input logic                    status_valid,
    input logic                    status_ready,
    input crz_status_t             status,
    input logic                    gate_start,
    input logic                    gate_ignore,
    input logic                    push,
    input logic        [      2:0] status_count,
    input logic                    status_lost,
    input logic                    release_valid,
    input logic                    ser_start,
    input logic                    ser_busy,
    input logic                    slot_writing,
    input logic                    first_word,
    input logic                    fill_slot_free,
    input logic        [      1:0] slots_writing,
    input logic                    wr_enable,
    input logic        [      7:0] wr_nrz_any,
    input logic                    enc_done,
    input logic                    enc_row_check_ok,
    input logic        [      6:0] queue_count,
    input logic        [      6:0] queue_pop,
    input logic                    parity_spent,
    input logic                    parity_spare_loaded,
    input logic        [      3:0] parity_read_addr
);

  localparam int unsigned STATUS_DEPTH = 4;

  // AXI write data: the source holds a word until it is taken
  a_axi_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n || chan_rst |-> !tready);

  // Status stream: held until taken, and a status that finds the queue full is flagged
  logic drop_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) drop_seen <= 1'b0;
    else drop_seen <= push && status_count == 3'(STATUS_DEPTH) && !(status_valid && status_ready);
  end

  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   status_valid && !status_ready && !chan_rst |=> status_valid && $stable(
      status
  ));

  a_status_count :
  assert property (@(posedge clk) disable iff (!rst_n) status_count <= 3'(STATUS_DEPTH));

  a_status_lost :
  assert property (@(posedge clk) disable iff (!rst_n) status_lost == drop_seen);

  // One status per gate, in order
  logic [2:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) owed <= '0;
    else owed <= owed + 3'(gate_start || gate_ignore) - 3'(push);
  end

  a_status_per_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   owed + 3'(gate_start || gate_ignore) - 3'(push) <= 3'd1);

  a_status_has_gate :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> owed != 0 || gate_start || gate_ignore);

  a_gate_resolved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_start || gate_ignore |-> push || ser_start);

  // One bank release per accepted gate
  logic [2:0] releases_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) releases_owed <= '0;
    else releases_owed <= releases_owed + 3'(gate_start) - 3'(release_valid);
  end

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   releases_owed + 3'(gate_start) - 3'(release_valid) <= 3'd1 &&
                   !(release_valid && releases_owed == 0 && !gate_start));

  // Buffer slots
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) slots_writing != 2'b11);

  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) first_word |-> fill_slot_free);

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ser_busy |-> slot_writing);

  // Write port quiet outside a sector
  a_port_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_enable |-> wr_nrz_any == '0);

  // Parity of every sector satisfies the last base row
  a_row_check :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done |-> enc_row_check_ok);

  // Serializer bit queue and parity prefetch
  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop <= queue_count);

  a_parity_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   parity_spent && parity_read_addr != 4'(LDPC_ROWS) |-> parity_spare_loaded);

endmodule

`ifndef SYNTHESIS
bind crz_write_path crz_write_path_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .chan_rst           (chan_rst),
    .tvalid             (wr.tvalid),
    .tready             (wr.tready),
    .tdata              (wr.tdata),
    .tlast              (wr.tlast),
    .status_valid       (status.valid),
    .status_ready       (status.ready),
    .status             (status.status),
    .gate_start         (gate.start),
    .gate_ignore        (gate.ignore),
    .push               (push),
    .status_count       (status_count),
    .status_lost        (status_lost),
    .release_valid      (release_bank_valid),
    .ser_start          (ser_start),
    .ser_busy           (ser_busy),
    .slot_writing       (slot_state[write_slot] == SLOT_WRITE),
    .first_word         (first_word),
    .fill_slot_free     (slot_state[fill_ptr] == SLOT_FREE),
    .slots_writing      ({slot_state[1] == SLOT_WRITE, slot_state[0] == SLOT_WRITE}),
    .wr_enable          (wr_enable),
    .wr_nrz_any         (8'(wr_nrz) | 8'(|wr_precomp)),
    .enc_done           (enc_done),
    .enc_row_check_ok   (u_encoder.row_check_ok),
    .queue_count        (u_serializer.queue_count),
    .queue_pop          (u_serializer.pop),
    .parity_spent       (u_serializer.word_spent),
    .parity_spare_loaded(u_serializer.spare_loaded),
    .parity_read_addr   (u_serializer.parity_read_addr)
);
`endif
