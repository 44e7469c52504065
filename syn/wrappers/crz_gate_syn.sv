// Gate qualification with flat ports for block layout

module crz_gate_syn
  import crz_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    chan_rst,
    input  logic                    rd_gate_in,
    input  logic                    wr_gate_in,
    input  logic                    zone_active_bank,
    input  logic       [ZONE_W-1:0] zone_active_zone,
    input  logic                    zone_pending_valid,
    input  logic       [ZONE_W-1:0] zone_pending_zone,
    input  logic                    zone_pending_loading,
    input  crz_retry_e              zone_retry,
    output logic                    zone_take,
    output logic                    rd_gate,
    output logic                    rd_start,
    output logic                    rd_ignore,
    output crz_result_e             rd_ignore_result,
    output crz_tag_t                rd_tag,
    output logic       [ SEQ_W-1:0] rd_seq,
    output logic                    wr_gate,
    output logic                    wr_start,
    output logic                    wr_ignore,
    output crz_result_e             wr_ignore_result,
    output crz_tag_t                wr_tag,
    output logic       [ SEQ_W-1:0] wr_seq,
    output logic                    overlap_event
);

  crz_zone_ctl_if zone (.clk(clk));
  crz_gate_if rd (.clk(clk));
  crz_gate_if wr (.clk(clk));

  assign zone.active_bank     = zone_active_bank;
  assign zone.active_zone     = zone_active_zone;
  assign zone.pending_valid   = zone_pending_valid;
  assign zone.pending_zone    = zone_pending_zone;
  assign zone.pending_loading = zone_pending_loading;
  assign zone.retry           = zone_retry;

  crz_gate u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .chan_rst     (chan_rst),
      .rd_gate_in   (rd_gate_in),
      .wr_gate_in   (wr_gate_in),
      .zone         (zone),
      .rd           (rd),
      .wr           (wr),
      .overlap_event(overlap_event)
  );

  assign zone_take        = zone.take;
  assign rd_gate          = rd.gate;
  assign rd_start         = rd.start;
  assign rd_ignore        = rd.ignore;
  assign rd_ignore_result = rd.ignore_result;
  assign rd_tag           = rd.tag;
  assign rd_seq           = rd.seq;
  assign wr_gate          = wr.gate;
  assign wr_start         = wr.start;
  assign wr_ignore        = wr.ignore;
  assign wr_ignore_result = wr.ignore_result;
  assign wr_tag           = wr.tag;
  assign wr_seq           = wr.seq;

endmodule
