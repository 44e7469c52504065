// Slot table and scheduler bundle

interface crz_manager_table_if #(
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS
);
  import crz_pkg::*;
  import crz_manager_pkg::*;

  // Slot table
  logic grant;
  logic free_llr_any;
  logic [1:0] free_llr;
  logic [SLOTS-1:0] sector_busy;
  sector_state_e [SLOTS-1:0] sector_state;
  logic [SLOTS-1:0][SLOTS-1:0] stop_before;
  logic [SLOTS-1:0][TIME_W-1:0] sector_left;
  logic [SLOTS-1:0][MARGIN_W-1:0] sector_need;
  logic [SLOTS-1:0] sector_expired;
  logic [SLOTS-1:0] sector_full;
  logic [SLOTS-1:0] sector_recorded;
  logic [SLOTS-1:0] sector_discard;
  logic [SLOTS-1:0][ORDER_W-1:0] sector_order;
  logic [SLOTS-1:0] sector_has_out;
  logic [SLOTS-1:0] sector_out;
  crz_ctx_t [SLOTS-1:0] sector_ctx;
  logic [SLOTS-1:0] sector_second;
  logic [SLOTS-1:0] sector_has_ap;
  logic [SLOTS-1:0][ITER_W-1:0] sector_iters;
  logic [SLOTS-1:0][15:0] sector_corrected;
  logic [SLOTS-1:0] sector_clean;
  logic [SLOTS-1:0] sector_ap_clean;
  logic [APRIORI_SLOTS-1:0] ap_busy;
  logic [OUTPUT_SLOTS-1:0] out_busy;

  // Scheduler decisions
  logic offer;
  logic [1:0] pick;
  logic first_ext;
  logic out_free;
  logic ap_free;
  logic taken;
  logic [1:0] offer_slot;
  logic done_final;
  logic done_replay;
  logic done_redecode;
  logic [1:0] done_slot;
  logic replay_start;
  logic [1:0] replay_pick;
  logic redecode_start;
  logic redecode_stop;
  logic [1:0] redecode_slot;
  logic redecode_cancel;
  logic [SLOTS-1:0] is_redecode;
  logic finish;
  logic [1:0] finish_slot;
  logic [SLOTS-1:0] erase_owned;

  modport slots(
      output grant,
      output free_llr_any,
      output free_llr,
      output sector_busy,
      output sector_state,
      output stop_before,
      output sector_left,
      output sector_need,
      output sector_expired,
      output sector_full,
      output sector_recorded,
      output sector_discard,
      output sector_order,
      output sector_has_out,
      output sector_out,
      output sector_ctx,
      output sector_second,
      output sector_has_ap,
      output sector_iters,
      output sector_corrected,
      output sector_clean,
      output sector_ap_clean,
      output ap_busy,
      output out_busy,
      input offer,
      input pick,
      input first_ext,
      input out_free,
      input ap_free,
      input taken,
      input offer_slot,
      input done_final,
      input done_replay,
      input done_redecode,
      input done_slot,
      input replay_start,
      input replay_pick,
      input redecode_start,
      input redecode_stop,
      input redecode_slot,
      input redecode_cancel,
      input is_redecode,
      input finish,
      input finish_slot,
      input erase_owned
  );

  modport scheduler(
      output offer,
      output pick,
      output first_ext,
      output out_free,
      output ap_free,
      output taken,
      output offer_slot,
      output done_final,
      output done_replay,
      output done_redecode,
      output done_slot,
      output replay_start,
      output replay_pick,
      output redecode_start,
      output redecode_stop,
      output redecode_slot,
      output redecode_cancel,
      output is_redecode,
      output finish,
      output finish_slot,
      output erase_owned,
      input grant,
      input free_llr_any,
      input free_llr,
      input sector_busy,
      input sector_state,
      input stop_before,
      input sector_left,
      input sector_need,
      input sector_expired,
      input sector_full,
      input sector_recorded,
      input sector_discard,
      input sector_order,
      input sector_has_out,
      input sector_out,
      input sector_ctx,
      input sector_second,
      input sector_has_ap,
      input sector_iters,
      input sector_corrected,
      input sector_clean,
      input sector_ap_clean,
      input ap_busy,
      input out_busy
  );

endinterface
