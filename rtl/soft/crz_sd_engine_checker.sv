// Window store and output half handshakes

module crz_sd_engine_checker
  import crz_pkg::*;
  import crz_sd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic          [1:0] alloc,
    input logic          [1:0] complete,
    input logic          [1:0] wr_en,
    input logic          [1:0] rd_free,
    input logic          [1:0] finish_write,
    input crz_sd_store_e [1:0] store_state,
    input crz_sd_half_e  [1:0] half_state
);

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    property alloc_empty;
      @(posedge clk) disable iff (!rst_n) alloc[b] |-> store_state[b] == STORE_EMPTY;
    endproperty

    property complete_filling;
      @(posedge clk) disable iff (!rst_n) complete[b] && !alloc[b] |-> store_state[b] == STORE_FILL;
    endproperty

    property write_filling;
      @(posedge clk) disable iff (!rst_n) wr_en[b] && !alloc[b] |-> store_state[b] == STORE_FILL;
    endproperty

    property free_ready;
      @(posedge clk) disable iff (!rst_n) rd_free[b] |-> half_state[b] == HALF_READY;
    endproperty

    property finish_writing;
      @(posedge clk) disable iff (!rst_n) finish_write[b] |-> half_state[b] == HALF_WRITE;
    endproperty

    assert property (alloc_empty)
    else $error("crz_sd_engine: store %0d allocated while in use", b);
    assert property (complete_filling)
    else $error("crz_sd_engine: store %0d completed while not filling", b);
    assert property (write_filling)
    else $error("crz_sd_engine: store %0d written while not filling", b);
    assert property (free_ready)
    else $error("crz_sd_engine: half %0d freed before it was complete", b);
    assert property (finish_writing)
    else $error("crz_sd_engine: half %0d completed while not written", b);
  end

endmodule

`ifndef SYNTHESIS
bind crz_sd_window crz_sd_engine_checker engine_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc       (alloc),
    .complete    (complete),
    .wr_en       (wr_en),
    .rd_free     (rd_free),
    .finish_write(finish_write),
    .store_state (store_state),
    .half_state  (half_state)
);
`endif
