// Slot table checker

module crz_manager_slots_checker
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic alloc_req,
    input logic alloc_ack,
    input logic [crz_manager_pkg::TIME_W-1:0] now,
    input logic [crz_pkg::LLR_SLOTS-1:0][crz_manager_pkg::TIME_W-1:0] sector_stop,
    input logic [crz_pkg::LLR_SLOTS-1:0][crz_pkg::LLR_SLOTS-1:0] stop_before,
    input logic [crz_pkg::LLR_SLOTS-1:0][crz_manager_pkg::TIME_W-1:0] sector_left,
    input crz_pkg::crz_ctx_t [crz_pkg::LLR_SLOTS-1:0] sector_ctx,
    input logic [crz_pkg::LLR_SLOTS-1:0][crz_manager_pkg::MARGIN_W-1:0] sector_need
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst); a_alloc_ack :
  assert property (alloc_req |=> alloc_ack)
  else $error("slot request without acknowledge");

  // Registered look-ahead of the scheduler
  for (genvar i = 0; i < int'(LLR_SLOTS); i++) begin : g_slot
    a_left :
    assert property (sector_left[i] == TIME_W'(sector_stop[i] - now))
    else $error("clocks left in slot %0d differ from its stop time", i);

    a_need :
    assert property (sector_need[i] == first_need(
        sector_ctx[i].retry, sector_ctx[i].dec.cap_first, sector_ctx[i].dec.cap_first_ext, LANES
    ))
    else $error("first-pass need of slot %0d differs from its context", i);

    for (genvar j = 0; j < int'(LLR_SLOTS); j++) begin : g_pair
      a_stop_before :
      assert property (stop_before[i][j] == ($signed(TIME_W'(sector_stop[i] - sector_stop[j])) < 0))
      else $error("stop-time order of slots %0d and %0d is stale", i, j);
    end
  end

endmodule

`ifndef SYNTHESIS
bind crz_manager_slots crz_manager_slots_checker #(
    .LANES(LANES)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .chan_rst   (chan_rst),
    .alloc_req  (fmt.alloc_req),
    .alloc_ack  (fmt.alloc_ack),
    .now        (now),
    .sector_stop(sector_stop),
    .stop_before(sector_table.stop_before),
    .sector_left(sector_table.sector_left),
    .sector_ctx (sector_table.sector_ctx),
    .sector_need(sector_table.sector_need)
);
`endif
