// Format unit checker

module crz_format_checker #(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned DEPTH   = 44
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       chan_rst,
    input logic                       frame_valid,
    input logic                       frame_ready,
    input logic                       frame_first,
    input logic                       frame_last,
    input logic                       alloc_req,
    input logic                       alloc_ack,
    input logic                       rec_valid,
    input logic                       gate_start,
    input logic [  $clog2(ENTRIES):0] entry_used,
    input logic                       push,
    input logic                       queue_full,
    input logic                       request_now,
    input logic [$clog2(DEPTH+1)-1:0] request_delta
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst);

  // Frame link never waits
  a_frame_ready :
  assert property (frame_valid |-> frame_ready)
  else $error("frame valid while ready is low");

  a_frame_marks :
  assert property ((frame_first || frame_last) |-> frame_valid)
  else $error("frame first or last without valid");

  a_frame_continuous :
  assert property (frame_valid && !frame_last |=> frame_valid || chan_rst)
  else $error("frame gap before last");

  // Slot handshake and gate bookkeeping
  a_alloc_ack :
  assert property (alloc_req |=> alloc_ack)
  else $error("slot request without acknowledge");

  a_gate_room :
  assert property (gate_start |-> entry_used != ($clog2(ENTRIES) + 1)'(ENTRIES))
  else $error("gate entry list overflow");

  a_frame_queue :
  assert property (push |-> !queue_full)
  else $error("frame queue overflow");

  a_frame_delay :
  assert property (request_now |-> request_delta <= ($clog2(DEPTH + 1))'(DEPTH - 5))
  else $error("frame start already passed the delay line");

  a_record_idle_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) chan_rst |=> !rec_valid)
  else $error("record during soft reset");

endmodule

`ifndef SYNTHESIS
bind crz_format crz_format_checker #(
    .ENTRIES(ENTRIES),
    .DEPTH  (DEPTH)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .chan_rst     (chan_rst),
    .frame_valid  (frame.valid),
    .frame_ready  (frame.ready),
    .frame_first  (frame.first),
    .frame_last   (frame.last),
    .alloc_req    (mgr.alloc_req),
    .alloc_ack    (mgr.alloc_ack),
    .rec_valid    (mgr.rec_valid),
    .gate_start   (gate.start || gate.ignore),
    .entry_used   (entry_used),
    .push         (push),
    .queue_full   (u_frame.queue[1].valid),
    .request_now  (request_now),
    .request_delta(request_delta)
);
`endif
