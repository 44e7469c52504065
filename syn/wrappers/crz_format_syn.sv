// Format unit with flat ports for block layout

module crz_format_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              chan_rst,
    input  crz_fmt_param_t   [                           1:0] fmt_param,
    input  crz_target_t      [                           1:0] target,
    input  crz_sd_param_t    [                           1:0] sd_param,
    input  crz_dec_param_t   [                           1:0] dec_param,
    input  logic                                              gate_gate,
    input  logic                                              gate_start,
    input  logic                                              gate_ignore,
    input  crz_result_e                                       gate_ignore_result,
    input  crz_tag_t                                          gate_tag,
    input  logic             [                     SEQ_W-1:0] gate_seq,
    input  logic                                              dec_valid,
    input  logic             [                     LANES-1:0] dec_x,
    input  logic             [           LANES-1:0][EQ_W-1:0] dec_y,
    input  logic             [                     LANES-1:0] dec_erase,
    input  crz_tag_t                                          dec_tag,
    input  logic                                              dec_restart,
    output logic                                              acq_preamble,
    output logic                                              acq_sync,
    output logic                                              acq_sector_end,
    output logic                                              frame_valid,
    input  logic                                              frame_ready,
    output logic                                              frame_first,
    output logic                                              frame_last,
    output logic             [           LANES-1:0][EQ_W-1:0] frame_y,
    output logic             [                     LANES-1:0] frame_erase,
    output logic             [          LANES-1:0][LLR_W-1:0] frame_apriori,
    output logic             [                           1:0] frame_llr_slot,
    output crz_ctx_t                                          frame_ctx,
    output logic                                              mgr_alloc_req,
    input  logic                                              mgr_alloc_ack,
    input  logic                                              mgr_alloc_ok,
    input  logic             [                           1:0] mgr_alloc_llr_slot,
    output logic                                              mgr_rec_valid,
    output logic             [                     SEQ_W-1:0] mgr_rec_seq,
    output logic             [                    ZONE_W-1:0] mgr_rec_zone,
    output crz_result_e                                       mgr_rec_result,
    output logic                                              mgr_rec_captured,
    output logic                                              mgr_rec_has_data,
    output logic             [                          13:0] mgr_rec_erased_bits,
    output logic             [                           4:0] mgr_rec_range_count,
    output crz_erase_range_t [              ERASE_RANGES-1:0] mgr_rec_ranges,
    output logic                                              release_bank_valid,
    output logic                                              release_bank
);

  crz_cfg_if cfg (.clk(clk));
  crz_gate_if gate (.clk(clk));
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_if acq (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame (.clk(clk));
  crz_fmt_mgr_if mgr (.clk(clk));

  // Tie off the zone fields and controls that the format unit does not read
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b]        = '0;
      cfg.bank[b].fmt    = fmt_param[b];
      cfg.bank[b].target = target[b];
      cfg.bank[b].sd     = sd_param[b];
      cfg.bank[b].dec    = dec_param[b];
    end
    cfg.glb = '0;
  end
  assign cfg.chan_rst           = chan_rst;

  assign gate.gate              = gate_gate;
  assign gate.start             = gate_start;
  assign gate.ignore            = gate_ignore;
  assign gate.ignore_result     = gate_ignore_result;
  assign gate.tag               = gate_tag;
  assign gate.seq               = gate_seq;
  assign dec.valid              = dec_valid;
  assign dec.x                  = dec_x;
  assign dec.y                  = dec_y;
  assign dec.erase              = dec_erase;
  assign dec.tag                = dec_tag;
  assign dec.restart            = dec_restart;
  assign frame.ready            = frame_ready;
  assign mgr.alloc_ack          = mgr_alloc_ack;
  assign mgr.alloc_ok           = mgr_alloc_ok;
  assign mgr.alloc_llr_slot     = mgr_alloc_llr_slot;

  crz_format #(
      .LANES(LANES)
  ) u_format (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (gate),
      .dec               (dec),
      .acq               (acq),
      .frame             (frame),
      .mgr               (mgr),
      .release_bank_valid(release_bank_valid),
      .release_bank      (release_bank)
  );

  assign acq_preamble        = acq.preamble;
  assign acq_sync            = acq.sync;
  assign acq_sector_end      = acq.sector_end;
  assign frame_valid         = frame.valid;
  assign frame_first         = frame.first;
  assign frame_last          = frame.last;
  assign frame_y             = frame.y;
  assign frame_erase         = frame.erase;
  assign frame_apriori       = frame.apriori;
  assign frame_llr_slot      = frame.llr_slot;
  assign frame_ctx           = frame.ctx;
  assign mgr_alloc_req       = mgr.alloc_req;
  assign mgr_rec_valid       = mgr.rec_valid;
  assign mgr_rec_seq         = mgr.rec_seq;
  assign mgr_rec_zone        = mgr.rec_zone;
  assign mgr_rec_result      = mgr.rec_result;
  assign mgr_rec_captured    = mgr.rec_captured;
  assign mgr_rec_has_data    = mgr.rec_has_data;
  assign mgr_rec_erased_bits = mgr.rec_erased_bits;
  assign mgr_rec_range_count = mgr.rec_range_count;
  assign mgr_rec_ranges      = mgr.rec_ranges;

endmodule
