// Decoder job scheduler with flat ports for block layout

module crz_mgr_sched_syn
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             chan_rst,
    input  logic                                             grant,
    input  logic                                             free_llr_any,
    input  logic          [              1:0]                free_llr,
    input  logic          [    LLR_SLOTS-1:0]                sector_busy,
    input  sector_state_e [    LLR_SLOTS-1:0]                sector_state,
    input  logic          [    LLR_SLOTS-1:0][LLR_SLOTS-1:0] stop_before,
    input  logic          [    LLR_SLOTS-1:0][   TIME_W-1:0] sector_left,
    input  logic          [    LLR_SLOTS-1:0][ MARGIN_W-1:0] sector_need,
    input  logic          [    LLR_SLOTS-1:0]                sector_expired,
    input  logic          [    LLR_SLOTS-1:0]                sector_full,
    input  logic          [    LLR_SLOTS-1:0]                sector_recorded,
    input  logic          [    LLR_SLOTS-1:0]                sector_discard,
    input  logic          [    LLR_SLOTS-1:0][  ORDER_W-1:0] sector_order,
    input  logic          [    LLR_SLOTS-1:0]                sector_has_out,
    input  logic          [    LLR_SLOTS-1:0]                sector_out,
    input  crz_ctx_t      [    LLR_SLOTS-1:0]                sector_ctx,
    input  logic          [    LLR_SLOTS-1:0]                sector_second,
    input  logic          [    LLR_SLOTS-1:0]                sector_has_ap,
    input  logic          [    LLR_SLOTS-1:0][   ITER_W-1:0] sector_iters,
    input  logic          [    LLR_SLOTS-1:0][         15:0] sector_corrected,
    input  logic          [    LLR_SLOTS-1:0]                sector_clean,
    input  logic          [    LLR_SLOTS-1:0]                sector_ap_clean,
    input  logic          [APRIORI_SLOTS-1:0]                ap_busy,
    input  logic          [ OUTPUT_SLOTS-1:0]                out_busy,
    output logic                                             offer,
    output logic          [              1:0]                pick,
    output logic                                             first_ext,
    output logic                                             out_free,
    output logic                                             ap_free,
    output logic                                             taken,
    output logic          [              1:0]                offer_slot,
    output logic                                             done_final,
    output logic                                             done_replay,
    output logic                                             done_redecode,
    output logic          [              1:0]                done_slot,
    output logic                                             replay_start,
    output logic          [              1:0]                replay_pick,
    output logic                                             redecode_start,
    output logic                                             redecode_stop,
    output logic          [              1:0]                redecode_slot,
    output logic                                             redecode_cancel,
    output logic          [    LLR_SLOTS-1:0]                is_redecode,
    output logic                                             finish,
    output logic          [              1:0]                finish_slot,
    output logic          [    LLR_SLOTS-1:0]                erase_owned,
    output logic                                             job_req_valid,
    output crz_dec_job_t                                     job_req,
    output logic                                             job_stop,
    output logic          [    LLR_SLOTS-1:0]                job_stop_slots,
    input  logic                                             job_req_ready,
    input  logic                                             job_done_valid,
    input  crz_dec_done_t                                    job_done,
    input  logic                                             alloc_req,
    input  logic                                             retained_valid,
    input  logic                                             redecode_accepted,
    input  logic                                             redecode_abandon,
    input  logic                                             redecode_push,
    input  logic                                             retain_release,
    input  logic                                             replay_reader_busy,
    input  logic                                             erase_busy,
    input  logic          [              1:0]                erase_slot,
    input  logic                                             erase_done,
    output logic                                             replay_start_q,
    output logic          [              1:0]                replay_slot_q,
    output logic                                             replay_zero_q,
    output logic                                             replay_cut,
    output logic                                             redecode_running,
    output logic                                             redecode_result,
    output logic                                             finish_ok,
    output logic          [       ITER_W-1:0]                finish_iters,
    output logic          [             15:0]                finish_corrected,
    output logic                                             finish_data,
    output logic                                             finish_second,
    output logic                                             finish_retain,
    output logic                                             erase_start,
    output logic          [              1:0]                erase_pick,
    output logic                                             erase_pick_ap
);

  crz_manager_table_if sector_table ();
  crz_dec_job_if job (.clk(clk));

  // Connect the slot table
  assign sector_table.grant            = grant;
  assign sector_table.free_llr_any     = free_llr_any;
  assign sector_table.free_llr         = free_llr;
  assign sector_table.sector_busy      = sector_busy;
  assign sector_table.sector_state     = sector_state;
  assign sector_table.stop_before      = stop_before;
  assign sector_table.sector_left      = sector_left;
  assign sector_table.sector_need      = sector_need;
  assign sector_table.sector_expired   = sector_expired;
  assign sector_table.sector_full      = sector_full;
  assign sector_table.sector_recorded  = sector_recorded;
  assign sector_table.sector_discard   = sector_discard;
  assign sector_table.sector_order     = sector_order;
  assign sector_table.sector_has_out   = sector_has_out;
  assign sector_table.sector_out       = sector_out;
  assign sector_table.sector_ctx       = sector_ctx;
  assign sector_table.sector_second    = sector_second;
  assign sector_table.sector_has_ap    = sector_has_ap;
  assign sector_table.sector_iters     = sector_iters;
  assign sector_table.sector_corrected = sector_corrected;
  assign sector_table.sector_clean     = sector_clean;
  assign sector_table.sector_ap_clean  = sector_ap_clean;
  assign sector_table.ap_busy          = ap_busy;
  assign sector_table.out_busy         = out_busy;

  // Connect the scheduler decisions
  assign offer                         = sector_table.offer;
  assign pick                          = sector_table.pick;
  assign first_ext                     = sector_table.first_ext;
  assign out_free                      = sector_table.out_free;
  assign ap_free                       = sector_table.ap_free;
  assign taken                         = sector_table.taken;
  assign offer_slot                    = sector_table.offer_slot;
  assign done_final                    = sector_table.done_final;
  assign done_replay                   = sector_table.done_replay;
  assign done_redecode                 = sector_table.done_redecode;
  assign done_slot                     = sector_table.done_slot;
  assign replay_start                  = sector_table.replay_start;
  assign replay_pick                   = sector_table.replay_pick;
  assign redecode_start                = sector_table.redecode_start;
  assign redecode_stop                 = sector_table.redecode_stop;
  assign redecode_slot                 = sector_table.redecode_slot;
  assign redecode_cancel               = sector_table.redecode_cancel;
  assign is_redecode                   = sector_table.is_redecode;
  assign finish                        = sector_table.finish;
  assign finish_slot                   = sector_table.finish_slot;
  assign erase_owned                   = sector_table.erase_owned;

  // Connect the decoder job port
  assign job_req_valid                 = job.req_valid;
  assign job_req                       = job.req;
  assign job_stop                      = job.stop;
  assign job_stop_slots                = job.stop_slots;
  assign job.req_ready                 = job_req_ready;
  assign job.done_valid                = job_done_valid;
  assign job.done                      = job_done;

  crz_manager_scheduler #(
      .LANES(LANES)
  ) u_scheduler (
      .clk               (clk),
      .rst_n             (rst_n),
      .chan_rst          (chan_rst),
      .sector_table      (sector_table),
      .job               (job),
      .alloc_req         (alloc_req),
      .retained_valid    (retained_valid),
      .redecode_accepted (redecode_accepted),
      .redecode_abandon  (redecode_abandon),
      .redecode_push     (redecode_push),
      .retain_release    (retain_release),
      .replay_reader_busy(replay_reader_busy),
      .erase_busy        (erase_busy),
      .erase_slot        (erase_slot),
      .erase_done        (erase_done),
      .replay_start_q    (replay_start_q),
      .replay_slot_q     (replay_slot_q),
      .replay_zero_q     (replay_zero_q),
      .replay_cut        (replay_cut),
      .redecode_running  (redecode_running),
      .redecode_result   (redecode_result),
      .finish_ok         (finish_ok),
      .finish_iters      (finish_iters),
      .finish_corrected  (finish_corrected),
      .finish_data       (finish_data),
      .finish_second     (finish_second),
      .finish_retain     (finish_retain),
      .erase_start       (erase_start),
      .erase_pick        (erase_pick),
      .erase_pick_ap     (erase_pick_ap)
  );

endmodule
