// Sector slot table with flat ports for block layout

module crz_mgr_slots_syn
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   chan_rst,
    output logic                                                   grant,
    output logic                                                   free_llr_any,
    output logic             [              1:0]                   free_llr,
    output logic             [    LLR_SLOTS-1:0]                   sector_busy,
    output sector_state_e    [    LLR_SLOTS-1:0]                   sector_state,
    output logic             [    LLR_SLOTS-1:0][   LLR_SLOTS-1:0] stop_before,
    output logic             [    LLR_SLOTS-1:0][      TIME_W-1:0] sector_left,
    output logic             [    LLR_SLOTS-1:0][    MARGIN_W-1:0] sector_need,
    output logic             [    LLR_SLOTS-1:0]                   sector_expired,
    output logic             [    LLR_SLOTS-1:0]                   sector_full,
    output logic             [    LLR_SLOTS-1:0]                   sector_recorded,
    output logic             [    LLR_SLOTS-1:0]                   sector_discard,
    output logic             [    LLR_SLOTS-1:0][     ORDER_W-1:0] sector_order,
    output logic             [    LLR_SLOTS-1:0]                   sector_has_out,
    output logic             [    LLR_SLOTS-1:0]                   sector_out,
    output crz_ctx_t         [    LLR_SLOTS-1:0]                   sector_ctx,
    output logic             [    LLR_SLOTS-1:0]                   sector_second,
    output logic             [    LLR_SLOTS-1:0]                   sector_has_ap,
    output logic             [    LLR_SLOTS-1:0][      ITER_W-1:0] sector_iters,
    output logic             [    LLR_SLOTS-1:0][            15:0] sector_corrected,
    output logic             [    LLR_SLOTS-1:0]                   sector_clean,
    output logic             [    LLR_SLOTS-1:0]                   sector_ap_clean,
    output logic             [APRIORI_SLOTS-1:0]                   ap_busy,
    output logic             [ OUTPUT_SLOTS-1:0]                   out_busy,
    input  logic                                                   offer,
    input  logic             [              1:0]                   pick,
    input  logic                                                   first_ext,
    input  logic                                                   out_free,
    input  logic                                                   ap_free,
    input  logic                                                   taken,
    input  logic             [              1:0]                   offer_slot,
    input  logic                                                   done_final,
    input  logic                                                   done_replay,
    input  logic                                                   done_redecode,
    input  logic             [              1:0]                   done_slot,
    input  logic                                                   replay_start,
    input  logic             [              1:0]                   replay_pick,
    input  logic                                                   redecode_start,
    input  logic                                                   redecode_stop,
    input  logic             [              1:0]                   redecode_slot,
    input  logic                                                   redecode_cancel,
    input  logic             [    LLR_SLOTS-1:0]                   is_redecode,
    input  logic                                                   finish,
    input  logic             [              1:0]                   finish_slot,
    input  logic             [    LLR_SLOTS-1:0]                   erase_owned,
    input  logic                                                   fmt_alloc_req,
    output logic                                                   fmt_alloc_ack,
    output logic                                                   fmt_alloc_ok,
    output logic             [              1:0]                   fmt_alloc_llr_slot,
    input  logic                                                   fmt_rec_valid,
    input  logic             [        SEQ_W-1:0]                   fmt_rec_seq,
    input  logic             [       ZONE_W-1:0]                   fmt_rec_zone,
    input  crz_result_e                                            fmt_rec_result,
    input  logic                                                   fmt_rec_captured,
    input  logic                                                   fmt_rec_has_data,
    input  logic             [             13:0]                   fmt_rec_erased_bits,
    input  logic             [              4:0]                   fmt_rec_range_count,
    input  crz_erase_range_t [ ERASE_RANGES-1:0]                   fmt_rec_ranges,
    input  logic                                                   frame_valid,
    input  logic                                                   frame_ready,
    input  logic                                                   frame_first,
    input  logic                                                   frame_last,
    input  logic             [        LANES-1:0][        EQ_W-1:0] frame_y,
    input  logic             [        LANES-1:0]                   frame_erase,
    input  logic             [        LANES-1:0][       LLR_W-1:0] frame_apriori,
    input  logic             [              1:0]                   frame_llr_slot,
    input  crz_ctx_t                                               frame_ctx,
    input  logic                                                   free_valid,
    input  logic                                                   free_slot,
    input  logic             [              1:0]                   fill_done,
    input  logic             [              1:0][             1:0] fill_slot,
    input  logic             [       DESC_W-1:0]                   desc_push_index,
    input  logic                                                   rec_dropped,
    input  logic                                                   retained_valid,
    input  logic             [              1:0]                   retained_sample,
    input  logic             [             13:0]                   retained_erased,
    input  logic             [              4:0]                   retained_range_count,
    input  crz_erase_range_t [ ERASE_RANGES-1:0]                   retained_ranges,
    input  crz_ctx_t                                               redecode_ctx,
    input  logic             [       ITER_W-1:0]                   done_iters,
    input  logic             [             15:0]                   done_corrected,
    input  logic                                                   redecode_abandon,
    input  logic                                                   erase_done,
    input  logic             [              1:0]                   erase_slot,
    input  logic                                                   erase_ap,
    input  logic                                                   redecode_drop,
    input  logic                                                   redecode_drop_slot,
    output logic             [    LLR_SLOTS-1:0][             1:0] sector_sample,
    output logic             [    LLR_SLOTS-1:0][      DESC_W-1:0] sector_desc,
    output logic             [    LLR_SLOTS-1:0][            13:0] sector_erased,
    output logic             [    LLR_SLOTS-1:0]                   sector_ap,
    output crz_erase_range_t [    LLR_SLOTS-1:0][ERASE_RANGES-1:0] sector_ranges,
    output logic             [    LLR_SLOTS-1:0][             4:0] sector_range_count,
    output logic             [              1:0]                   replay_sample,
    output logic             [              1:0]                   capture_count
);

  crz_manager_table_if sector_table ();
  crz_fmt_mgr_if fmt (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame (.clk(clk));

  // Connect the slot table outputs
  assign grant                        = sector_table.grant;
  assign free_llr_any                 = sector_table.free_llr_any;
  assign free_llr                     = sector_table.free_llr;
  assign sector_busy                  = sector_table.sector_busy;
  assign sector_state                 = sector_table.sector_state;
  assign stop_before                  = sector_table.stop_before;
  assign sector_left                  = sector_table.sector_left;
  assign sector_need                  = sector_table.sector_need;
  assign sector_expired               = sector_table.sector_expired;
  assign sector_full                  = sector_table.sector_full;
  assign sector_recorded              = sector_table.sector_recorded;
  assign sector_discard               = sector_table.sector_discard;
  assign sector_order                 = sector_table.sector_order;
  assign sector_has_out               = sector_table.sector_has_out;
  assign sector_out                   = sector_table.sector_out;
  assign sector_ctx                   = sector_table.sector_ctx;
  assign sector_second                = sector_table.sector_second;
  assign sector_has_ap                = sector_table.sector_has_ap;
  assign sector_iters                 = sector_table.sector_iters;
  assign sector_corrected             = sector_table.sector_corrected;
  assign sector_clean                 = sector_table.sector_clean;
  assign sector_ap_clean              = sector_table.sector_ap_clean;
  assign ap_busy                      = sector_table.ap_busy;
  assign out_busy                     = sector_table.out_busy;

  // Connect the scheduler decisions
  assign sector_table.offer           = offer;
  assign sector_table.pick            = pick;
  assign sector_table.first_ext       = first_ext;
  assign sector_table.out_free        = out_free;
  assign sector_table.ap_free         = ap_free;
  assign sector_table.taken           = taken;
  assign sector_table.offer_slot      = offer_slot;
  assign sector_table.done_final      = done_final;
  assign sector_table.done_replay     = done_replay;
  assign sector_table.done_redecode   = done_redecode;
  assign sector_table.done_slot       = done_slot;
  assign sector_table.replay_start    = replay_start;
  assign sector_table.replay_pick     = replay_pick;
  assign sector_table.redecode_start  = redecode_start;
  assign sector_table.redecode_stop   = redecode_stop;
  assign sector_table.redecode_slot   = redecode_slot;
  assign sector_table.redecode_cancel = redecode_cancel;
  assign sector_table.is_redecode     = is_redecode;
  assign sector_table.finish          = finish;
  assign sector_table.finish_slot     = finish_slot;
  assign sector_table.erase_owned     = erase_owned;

  // Connect the format unit
  assign fmt.alloc_req                = fmt_alloc_req;
  assign fmt_alloc_ack                = fmt.alloc_ack;
  assign fmt_alloc_ok                 = fmt.alloc_ok;
  assign fmt_alloc_llr_slot           = fmt.alloc_llr_slot;
  assign fmt.rec_valid                = fmt_rec_valid;
  assign fmt.rec_seq                  = fmt_rec_seq;
  assign fmt.rec_zone                 = fmt_rec_zone;
  assign fmt.rec_result               = fmt_rec_result;
  assign fmt.rec_captured             = fmt_rec_captured;
  assign fmt.rec_has_data             = fmt_rec_has_data;
  assign fmt.rec_erased_bits          = fmt_rec_erased_bits;
  assign fmt.rec_range_count          = fmt_rec_range_count;
  assign fmt.rec_ranges               = fmt_rec_ranges;

  // Connect the live frame monitor
  assign frame.valid                  = frame_valid;
  assign frame.ready                  = frame_ready;
  assign frame.first                  = frame_first;
  assign frame.last                   = frame_last;
  assign frame.y                      = frame_y;
  assign frame.erase                  = frame_erase;
  assign frame.apriori                = frame_apriori;
  assign frame.llr_slot               = frame_llr_slot;
  assign frame.ctx                    = frame_ctx;

  crz_manager_slots #(
      .LANES(LANES)
  ) u_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chan_rst            (chan_rst),
      .sector_table        (sector_table),
      .fmt                 (fmt),
      .frame               (frame),
      .free_valid          (free_valid),
      .free_slot           (free_slot),
      .fill_done           (fill_done),
      .fill_slot           (fill_slot),
      .desc_push_index     (desc_push_index),
      .rec_dropped         (rec_dropped),
      .retained_valid      (retained_valid),
      .retained_sample     (retained_sample),
      .retained_erased     (retained_erased),
      .retained_range_count(retained_range_count),
      .retained_ranges     (retained_ranges),
      .redecode_ctx        (redecode_ctx),
      .done_iters          (done_iters),
      .done_corrected      (done_corrected),
      .redecode_abandon    (redecode_abandon),
      .erase_done          (erase_done),
      .erase_slot          (erase_slot),
      .erase_ap            (erase_ap),
      .redecode_drop       (redecode_drop),
      .redecode_drop_slot  (redecode_drop_slot),
      .sector_sample       (sector_sample),
      .sector_desc         (sector_desc),
      .sector_erased       (sector_erased),
      .sector_ap           (sector_ap),
      .sector_ranges       (sector_ranges),
      .sector_range_count  (sector_range_count),
      .replay_sample       (replay_sample),
      .capture_count       (capture_count)
  );

endmodule
