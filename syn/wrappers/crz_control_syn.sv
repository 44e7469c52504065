// Register block with flat ports for block layout

module crz_control_syn
  import crz_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic            [APB_ADDR_W-1:0] paddr,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic            [APB_DATA_W-1:0] pwdata,
    input  logic            [           3:0] pstrb,
    input  logic            [           2:0] pprot,
    output logic                             pready,
    output logic            [APB_DATA_W-1:0] prdata,
    output logic                             pslverr,
    output crz_zone_t       [           1:0] cfg_bank,
    output crz_global_t                      cfg_glb,
    output logic                             cfg_chan_rst,
    output logic                             zone_active_bank,
    output logic            [    ZONE_W-1:0] zone_active_zone,
    output logic                             zone_pending_valid,
    output logic            [    ZONE_W-1:0] zone_pending_zone,
    output logic                             zone_pending_loading,
    output crz_retry_e                       zone_retry,
    input  logic                             zone_take,
    input  logic                             zone_release_fmt,
    input  logic                             zone_release_fmt_bank,
    input  logic                             zone_release_wr,
    input  logic                             zone_release_wr_bank,
    output logic                             retain_release_cmd,
    output logic                             retain_redecode_cmd,
    output logic            [     SEQ_W-1:0] retain_redecode_seq,
    output logic                             retain_redecode_bank,
    output logic            [    ZONE_W-1:0] retain_redecode_zone,
    output crz_retry_e                       retain_redecode_retry,
    input  logic                             retain_retained,
    input  logic            [     SEQ_W-1:0] retain_retained_seq,
    input  logic                             retain_busy,
    input  logic                             retain_refused,
    input  crz_loop_state_t                  loop_state,
    input  crz_event_t                       events,
    input  logic                             status_valid,
    input  crz_status_t                      status_word,
    input  logic                             status_ready,
    input  logic                             wr_status_lost,
    input  logic                             rd_status_lost,
    output logic                             irq
);

  crz_apb_if apb (.clk(clk));
  crz_cfg_if cfg (.clk(clk));
  crz_zone_ctl_if zone (.clk(clk));
  crz_retain_if retain (.clk(clk));
  crz_status_if status_bus (.clk(clk));

  // Connect the APB port
  assign apb.paddr             = paddr;
  assign apb.psel              = psel;
  assign apb.penable           = penable;
  assign apb.pwrite            = pwrite;
  assign apb.pwdata            = pwdata;
  assign apb.pstrb             = pstrb;
  assign apb.pprot             = pprot;
  assign pready                = apb.pready;
  assign prdata                = apb.prdata;
  assign pslverr               = apb.pslverr;

  // Connect the zone banks and global controls
  assign cfg_bank[0]           = cfg.bank[0];
  assign cfg_bank[1]           = cfg.bank[1];
  assign cfg_glb               = cfg.glb;
  assign cfg_chan_rst          = cfg.chan_rst;

  // Connect the zone hand-over
  assign zone_active_bank      = zone.active_bank;
  assign zone_active_zone      = zone.active_zone;
  assign zone_pending_valid    = zone.pending_valid;
  assign zone_pending_zone     = zone.pending_zone;
  assign zone_pending_loading  = zone.pending_loading;
  assign zone_retry            = zone.retry;
  assign zone.take             = zone_take;
  assign zone.release_fmt      = zone_release_fmt;
  assign zone.release_fmt_bank = zone_release_fmt_bank;
  assign zone.release_wr       = zone_release_wr;
  assign zone.release_wr_bank  = zone_release_wr_bank;

  // Connect the retained-sector commands
  assign retain_release_cmd    = retain.release_cmd;
  assign retain_redecode_cmd   = retain.redecode_cmd;
  assign retain_redecode_seq   = retain.redecode_seq;
  assign retain_redecode_bank  = retain.redecode_bank;
  assign retain_redecode_zone  = retain.redecode_zone;
  assign retain_redecode_retry = retain.redecode_retry;
  assign retain.retained       = retain_retained;
  assign retain.retained_seq   = retain_retained_seq;
  assign retain.busy           = retain_busy;
  assign retain.refused        = retain_refused;

  // Connect the status monitor
  assign status_bus.valid      = status_valid;
  assign status_bus.status     = status_word;
  assign status_bus.ready      = status_ready;

  crz_control u_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb           (apb),
      .cfg           (cfg),
      .zone          (zone),
      .retain        (retain),
      .loop_state    (loop_state),
      .events        (events),
      .status        (status_bus),
      .wr_status_lost(wr_status_lost),
      .rd_status_lost(rd_status_lost),
      .irq           (irq)
  );

endmodule
