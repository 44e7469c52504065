// Format unit cover points

module crz_format_cover (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic frame_mark_a,
    input logic frame_mark_b,
    input logic frame_window_b,
    input logic frame_forced,
    input logic sync_missed,
    input logic preamble_expired,
    input logic gate_fell,
    input logic orphan,
    input logic capturing,
    input logic restart
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Framing
  c_frame_mark_a :
  cover property (frame_mark_a);
  c_frame_mark_b :
  cover property (frame_mark_b);
  c_frame_window_b :
  cover property (frame_window_b);
  c_frame_forced :
  cover property (frame_forced);
  c_sync_missed :
  cover property (sync_missed);
  c_preamble_expired :
  cover property (preamble_expired);

  // Early ends
  c_gate_fell :
  cover property (gate_fell);
  c_orphan_start :
  cover property (orphan);
  c_soft_reset_mid_sector :
  cover property (chan_rst && capturing);

  // Open start closed after the first clock
  c_restart :
  cover property (restart);

endmodule

bind crz_format crz_format_cover u_format_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .chan_rst        (chan_rst),
    .frame_mark_a    (framed_now && match_any && match_is_a),
    .frame_mark_b    (framed_now && match_any && !match_is_a && window_a_valid),
    .frame_window_b  (framed_now && match_any && !window_a_valid),
    .frame_forced    (framed_now && !match_any),
    .sync_missed     (s4_valid && state == SECTOR_SEARCH && window_b_over && !framed_now),
    .preamble_expired(pre_expired && !sector_orphan),
    .gate_fell       (gate_fell),
    .orphan          (s4_start && sector_orphan),
    .capturing       (state == SECTOR_CAPTURE),
    .restart         (dec.valid && dec.restart)
);
