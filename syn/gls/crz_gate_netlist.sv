// Gate qualification netlist behind the unit's own ports

module crz_gate
  import crz_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                chan_rst,
    input  logic                rd_gate_in,
    input  logic                wr_gate_in,
           crz_zone_ctl_if.gate zone,
           crz_gate_if.src      rd,
           crz_gate_if.src      wr,
    output logic                overlap_event
);

  crz_gate_syn u_netlist (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chan_rst            (chan_rst),
      .rd_gate_in          (rd_gate_in),
      .wr_gate_in          (wr_gate_in),
      .zone_active_bank    (zone.active_bank),
      .zone_active_zone    (zone.active_zone),
      .zone_pending_valid  (zone.pending_valid),
      .zone_pending_zone   (zone.pending_zone),
      .zone_pending_loading(zone.pending_loading),
      .zone_retry          (zone.retry),
      .zone_take           (zone.take),
      .rd_gate             (rd.gate),
      .rd_start            (rd.start),
      .rd_ignore           (rd.ignore),
      .rd_ignore_result    (rd.ignore_result),
      .rd_tag              (rd.tag),
      .rd_seq              (rd.seq),
      .wr_gate             (wr.gate),
      .wr_start            (wr.start),
      .wr_ignore           (wr.ignore),
      .wr_ignore_result    (wr.ignore_result),
      .wr_tag              (wr.tag),
      .wr_seq              (wr.seq),
      .overlap_event       (overlap_event)
  );

endmodule
