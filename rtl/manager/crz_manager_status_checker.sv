// Descriptor queue checker

module crz_manager_status_checker #(
    parameter int unsigned ENTRIES = 16
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     chan_rst,
    input logic                                     desc_valid,
    input logic                                     desc_ready,
    input crz_pkg::crz_desc_t                       desc_value,
    input logic                                     rec_valid,
    input logic                                     desc_full,
    input logic                                     desc_drop,
    input logic                                     rec_dropped,
    input logic                                     status_lost,
    input logic                                     fill,
    input logic                                     fill_complete,
    input logic               [$clog2(ENTRIES)-1:0] fill_index,
    input logic               [$clog2(ENTRIES)-1:0] read_ptr,
    input logic               [  $clog2(ENTRIES):0] used
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic [INDEX_W-1:0] fill_offset;

  assign fill_offset = fill_index - read_ptr;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst); a_desc_hold :
  assert property (desc_valid && !desc_ready |=> chan_rst || (desc_valid && $stable(desc_value)))
  else $error("descriptor changed before it was taken");

  // Drops
  a_drop_full :
  assert property (desc_drop |-> desc_full && rec_valid)
  else $error("descriptor dropped below a full queue");

  a_drop_record :
  assert property (rec_valid && desc_full |-> desc_drop && rec_dropped)
  else $error("record at a full queue not dropped");

  a_drop_sector :
  assert property (rec_dropped == desc_drop)
  else $error("record and sector drop disagree");

  a_drop_report :
  assert property (desc_drop |=> status_lost)
  else $error("dropped status not reported");

  // Check the report without the reset gate, because a drop just before a soft reset is reported
  a_report_cause :
  assert property (@(posedge clk) disable iff (!rst_n) status_lost |-> $past(desc_drop))
  else $error("status loss reported without a drop");

  // Fills
  a_fill_owned :
  assert property (fill |-> !fill_complete && (INDEX_W + 1)'(fill_offset) < used)
  else $error("fill into a descriptor that is not waiting for it");

endmodule

`ifndef SYNTHESIS
bind crz_manager_status crz_manager_status_checker #(
    .ENTRIES(crz_manager_pkg::DESC_ENTRIES)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .chan_rst     (chan_rst),
    .desc_valid   (desc.valid),
    .desc_ready   (desc.ready),
    .desc_value   (desc.desc),
    .rec_valid    (rec_valid),
    .desc_full    (desc_full),
    .desc_drop    (desc_drop),
    .rec_dropped  (rec_dropped),
    .status_lost  (status_lost),
    .fill         (desc_fill),
    .fill_complete(u_desc.complete[desc_fill_index]),
    .fill_index   (desc_fill_index),
    .read_ptr     (u_desc.read_ptr),
    .used         (u_desc.used)
);
`endif
