// Gate qualification cover points

module crz_gate_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       take,
    input logic [2:0] retry,
    input logic       rd_overlap,
    input logic       wr_overlap,
    input logic       not_ready,
    input logic       overlap_event
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Sectors started in each retry mode
  c_retry_normal :
  cover property (take && retry == 3'(crz_pkg::RETRY_NORMAL));
  c_retry_extended :
  cover property (take && retry == 3'(crz_pkg::RETRY_EXTENDED));
  c_retry_force_sync :
  cover property (take && retry == 3'(crz_pkg::RETRY_FORCE_SYNC));
  c_retry_frozen :
  cover property (take && retry == 3'(crz_pkg::RETRY_FROZEN));
  c_retry_redecode :
  cover property (take && retry == 3'(crz_pkg::RETRY_REDECODE));

  // Refused gates
  c_rd_gate_in_write :
  cover property (rd_overlap);
  c_wr_gate_in_read :
  cover property (wr_overlap);
  c_gate_zone_not_ready :
  cover property (not_ready);
  c_gate_overlap :
  cover property (overlap_event);

endmodule

bind crz_gate crz_gate_cover u_gate_cover (
    .clk(clk),
    .rst_n(rst_n),
    .take(zone.take),
    .retry(zone.retry),
    .rd_overlap(rd_ignore && rd_ignore_result == crz_pkg::RESULT_GATE_OVERLAP),
    .wr_overlap(wr_ignore && wr_ignore_result == crz_pkg::RESULT_GATE_OVERLAP),
    .not_ready    ((rd_ignore && rd_ignore_result == crz_pkg::RESULT_ZONE_NOT_READY)
                   || (wr_ignore && wr_ignore_result == crz_pkg::RESULT_ZONE_NOT_READY)),
    .overlap_event(overlap_event)
);
