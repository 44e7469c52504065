// Decoder job scheduler

module crz_manager_scheduler
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    crz_dec_job_if.mgr job,
    input logic alloc_req,
    input logic grant,
    input logic free_llr_any,
    input logic [1:0] free_llr,
    input logic [LLR_SLOTS-1:0] sector_busy,
    input sector_state_e [LLR_SLOTS-1:0] sector_state,
    input logic [LLR_SLOTS-1:0][LLR_SLOTS-1:0] stop_before,
    input logic [LLR_SLOTS-1:0][TIME_W-1:0] sector_left,
    input logic [LLR_SLOTS-1:0][MARGIN_W-1:0] sector_need,
    input logic [LLR_SLOTS-1:0] sector_expired,
    input logic [LLR_SLOTS-1:0] sector_full,
    input logic [LLR_SLOTS-1:0] sector_recorded,
    input logic [LLR_SLOTS-1:0] sector_discard,
    input logic [LLR_SLOTS-1:0][ORDER_W-1:0] sector_order,
    input logic [LLR_SLOTS-1:0] sector_has_out,
    input logic [LLR_SLOTS-1:0] sector_out,
    input crz_ctx_t [LLR_SLOTS-1:0] sector_ctx,
    input logic [LLR_SLOTS-1:0] sector_second,
    input logic [LLR_SLOTS-1:0] sector_has_ap,
    input logic [LLR_SLOTS-1:0][ITER_W-1:0] sector_iters,
    input logic [LLR_SLOTS-1:0][15:0] sector_corrected,
    input logic [LLR_SLOTS-1:0] sector_clean,
    input logic [LLR_SLOTS-1:0] sector_ap_clean,
    input logic [APRIORI_SLOTS-1:0] ap_busy,
    input logic [OUTPUT_SLOTS-1:0] out_busy,
    input logic retained_valid,
    input logic redecode_accepted,
    input logic redecode_abandon,
    input logic redecode_push,
    input logic retain_release,
    input logic replay_reader_busy,
    input logic erase_busy,
    input logic [1:0] erase_slot,
    input logic erase_done,
    output logic offer,
    output logic [1:0] pick,
    output logic first_ext,
    output logic out_free,
    output logic ap_free,
    output logic taken,
    output logic [1:0] offer_slot,
    output logic done_final,
    output logic done_replay,
    output logic done_redecode,
    output logic [1:0] done_slot,
    output logic replay_start,
    output logic [1:0] replay_pick,
    output logic replay_start_q,
    output logic [1:0] replay_slot_q,
    output logic replay_zero_q,
    output logic replay_cut,
    output logic redecode_start,
    output logic redecode_stop,
    output logic redecode_running,
    output logic [1:0] redecode_slot,
    output logic redecode_cancel,
    output logic redecode_result,
    output logic [LLR_SLOTS-1:0] is_redecode,
    output logic finish,
    output logic [1:0] finish_slot,
    output logic finish_ok,
    output logic [ITER_W-1:0] finish_iters,
    output logic [15:0] finish_corrected,
    output logic finish_data,
    output logic finish_second,
    output logic finish_retain,
    output logic erase_start,
    output logic [1:0] erase_pick,
    output logic erase_pick_ap,
    output logic [LLR_SLOTS-1:0] erase_owned
);

  localparam int unsigned REPLAY_CLOCKS = replay_clocks(LANES);
  localparam logic signed [MARGIN_W-1:0] REPLAY_NEED = MARGIN_W'(REPLAY_CLOCKS + MIN_DECODE_CLOCKS);

  // An element of a signed packed array reads unsigned, so every margin compare casts it
  logic [LLR_SLOTS-1:0][MARGIN_W-1:0] sector_margin;
  logic [LLR_SLOTS-1:0] first_fits;
  logic signed [MARGIN_W-1:0] done_margin;
  logic ap_free_any;
  logic replay_busy;
  logic replay_pick_any;
  logic replay_drop;
  logic done_owned;
  logic ready_seen;

  // Scheduling
  logic [LLR_SLOTS-1:0] ready;
  logic [LLR_SLOTS-1:0] runnable;
  logic expire_any;
  logic [1:0] expire_pick;
  logic [LLR_SLOTS-1:0] pending;
  logic oldest_any;
  logic [1:0] oldest;
  logic pick_any;
  logic out_free_any;
  logic out_allowed;
  logic pick_redecode;
  logic redecode_ready;

  // Erase passes
  logic [LLR_SLOTS-1:0] erase_need_llr;
  logic [LLR_SLOTS-1:0] erase_need_ap;
  logic erase_pick_any;

  // Find the oldest sector without a final result
  always_comb begin
    oldest_any = 1'b0;
    oldest = '0;
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      pending[s] = sector_busy[s] && sector_state[s] != SECTOR_FINAL && !sector_discard[s] &&
          !is_redecode[s];
      if (pending[s] && (!oldest_any || $signed(sector_order[s] - sector_order[oldest]) < 0)) begin
        oldest_any = 1'b1;
        oldest = 2'(s);
      end
    end
  end

  // Choose the earliest deadline among the ready jobs that can get an output slot
  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    out_free_any = out_busy != '1;
    out_free = out_busy[0];
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      ready[s] = sector_busy[s] && sector_full[s] && sector_recorded[s] && !sector_discard[s] &&
          !sector_expired[s] && !is_redecode[s] && sector_clean[s] &&
          (sector_state[s] == SECTOR_WAIT || sector_state[s] == SECTOR_SECOND_WAIT);
      runnable[s] = ready[s] && (sector_has_out[s] || (out_free_any &&
          ((oldest_any && oldest == 2'(s)) || (oldest_any && sector_has_out[oldest]) ||
           (out_busy == '0))));
      if (runnable[s] && (!pick_any || stop_before[s][pick])) begin
        pick_any = 1'b1;
        pick = 2'(s);
      end
    end

    // Give the decoder to a re-decode only when no live job is ready
    pick_redecode = 1'b0;
    if (!pick_any && redecode_ready && !redecode_stop && out_free_any) begin
      pick_any = 1'b1;
      pick = redecode_slot;
      pick_redecode = 1'b1;
    end
    out_allowed = pick_any;
  end

  // Time left before each stop, and whether a first pass still leaves room for a replay
  always_comb begin
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      sector_margin[s] = sector_expired[s] ? -MARGIN_W'(1) : MARGIN_W'($signed(sector_left[s]));
      first_fits[s] = $signed(sector_margin[s]) >= $signed(sector_need[s]);
    end
    ap_free_any = ap_busy != '1;
    ap_free = ap_busy[0];
    first_ext = ap_free_any && (sector_state[pick] == SECTOR_WAIT) && !pick_redecode &&
        first_fits[pick];
  end

  function automatic logic [ITER_W-1:0] pick_cap(input logic [1:0] slot);
    if (sector_state[slot] == SECTOR_SECOND_WAIT) begin
      return (sector_ctx[slot].retry == RETRY_EXTENDED) ? sector_ctx[slot].dec.cap_second_ext :
          sector_ctx[slot].dec.cap_second;
    end
    return (sector_ctx[slot].retry == RETRY_EXTENDED) ? sector_ctx[slot].dec.cap_first_ext :
        sector_ctx[slot].dec.cap_first;
  endfunction

  // Offer the chosen job once the decoder can take one
  assign offer = !job.req_valid && ready_seen && pick_any && out_allowed;
  assign taken = job.req_valid && job.req_ready;

  // Decide what a finished decode leads to
  assign done_slot = job.done.llr_slot;
  assign done_owned = sector_busy[done_slot] && sector_state[done_slot] == SECTOR_RUNNING;
  assign done_final = job.done_valid && done_owned;
  assign done_redecode = done_final && is_redecode[done_slot];
  assign done_margin = sector_margin[done_slot];
  assign done_replay = done_final && !done_redecode && !job.done.syndrome_ok &&
      !sector_second[done_slot] && sector_has_ap[done_slot] && done_margin >= REPLAY_NEED;

  // Start the earliest replay that can still meet its deadline
  always_comb begin
    replay_pick_any = 1'b0;
    replay_pick = '0;
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      if (sector_busy[s] && sector_state[s] == SECTOR_REPLAY_WAIT && sector_ap_clean[s] &&
          (!replay_pick_any || stop_before[s][replay_pick])) begin
        replay_pick_any = 1'b1;
        replay_pick = 2'(s);
      end
    end
    replay_start = replay_pick_any && !replay_busy && !done_final && !redecode_start &&
        $signed(sector_margin[replay_pick]) >= REPLAY_NEED;
    replay_drop = replay_pick_any && !replay_busy && !done_final && !replay_start;
  end

  // Close a waiting sector whose stop time has passed, so that it frees its LLR slot
  always_comb begin
    expire_any  = 1'b0;
    expire_pick = '0;
    for (int s = int'(LLR_SLOTS) - 1; s >= 0; s--) begin
      if (sector_busy[s] && sector_expired[s] && sector_full[s] && sector_recorded[s] &&
          !sector_discard[s] && !erase_owned[s] && (sector_state[s] == SECTOR_WAIT ||
                                 sector_state[s] == SECTOR_REPLAY_WAIT ||
                                 sector_state[s] == SECTOR_SECOND_WAIT)) begin
        expire_any  = 1'b1;
        expire_pick = 2'(s);
      end
    end
  end

  // Close a sector with its last result
  always_comb begin
    finish = 1'b0;
    finish_slot = done_slot;
    finish_ok = job.done.syndrome_ok;
    finish_iters = job.done.iters;
    finish_corrected = job.done.corrected_bits;
    finish_data = 1'b1;
    finish_second = sector_second[done_slot];
    if (done_final && !done_replay && !done_redecode) begin
      finish = 1'b1;
    end else if (replay_drop) begin
      finish = 1'b1;
      finish_slot = replay_pick;
      finish_ok = 1'b0;
      finish_iters = sector_iters[replay_pick];
      finish_corrected = sector_corrected[replay_pick];
      finish_second = 1'b0;
    end else if (expire_any && !(done_final && !done_redecode)) begin
      finish = 1'b1;
      finish_slot = expire_pick;
      finish_ok = 1'b0;
      finish_iters = sector_iters[expire_pick];
      finish_corrected = sector_corrected[expire_pick];
      finish_data = sector_has_out[expire_pick];
      finish_second = 1'b0;
    end
    finish_retain = !finish_ok && !retained_valid;
  end

  // Hold the offer until the decoder takes it
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      job.req_valid <= 1'b0;
      job.req <= '0;
      ready_seen <= 1'b0;
      offer_slot <= '0;
    end else begin
      ready_seen <= job.req_ready && !(job.req_valid && job.req_ready);
      if (offer) begin
        offer_slot <= pick;
        job.req_valid <= 1'b1;
        job.req.seq <= sector_ctx[pick].seq;
        job.req.llr_slot <= pick;
        job.req.out_slot <= sector_has_out[pick] ? sector_out[pick] : out_free;
        job.req.ap_slot <= ap_free;
        job.req.second <= sector_state[pick] == SECTOR_SECOND_WAIT;
        job.req.write_ext <= first_ext;
        job.req.cap <= pick_cap(pick);
      end
      if (taken) job.req_valid <= 1'b0;
    end
  end

  // Stop jobs at their stop time, and a cancelled re-decode at once
  always_comb begin
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      job.stop_slots[s] = sector_busy[s] && sector_state[s] == SECTOR_RUNNING &&
          (sector_expired[s] || (is_redecode[s] && redecode_cancel));
    end
  end
  assign job.stop = |job.stop_slots;

  // Decide on a re-decode command, its start and its cancellation
  assign redecode_start = redecode_accepted && !redecode_abandon && !redecode_running &&
      !redecode_push && retained_valid && sector_busy == '0 && !replay_busy && !alloc_req;
  assign redecode_stop = redecode_running && !redecode_cancel &&
      (grant || retain_release || redecode_abandon);
  assign redecode_ready = redecode_running && !redecode_cancel &&
      sector_busy[redecode_slot] && sector_full[redecode_slot] && sector_clean[redecode_slot] &&
      sector_state[redecode_slot] == SECTOR_WAIT;
  assign redecode_result = done_redecode && !redecode_cancel && !redecode_abandon;

  always_comb begin
    is_redecode = '0;
    if (redecode_running) is_redecode[redecode_slot] = 1'b1;
  end

  // Track the re-decode run until its job ends or its slot is freed
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      redecode_running <= 1'b0;
      redecode_slot <= '0;
      redecode_cancel <= 1'b0;
    end else begin
      if (redecode_start) begin
        redecode_running <= 1'b1;
        redecode_slot <= free_llr;
        redecode_cancel <= 1'b0;
      end
      if (redecode_stop) redecode_cancel <= 1'b1;
      if (redecode_running && redecode_cancel && !sector_busy[redecode_slot]) begin
        redecode_running <= 1'b0;
        redecode_cancel  <= 1'b0;
      end
      if (done_redecode) begin
        redecode_running <= 1'b0;
        redecode_cancel  <= 1'b0;
      end
    end
  end

  // Queue erase passes, channel LLRs first, lowest slot first
  always_comb begin
    erase_pick_any = 1'b0;
    erase_pick = '0;
    erase_pick_ap = 1'b0;
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      erase_need_llr[s] = sector_busy[s] && sector_full[s] && sector_recorded[s] &&
          !sector_discard[s] && !sector_clean[s] && !(is_redecode[s] && redecode_cancel) &&
          (sector_state[s] == SECTOR_WAIT || sector_state[s] == SECTOR_SECOND_WAIT);
      erase_need_ap[s] = sector_busy[s] && sector_state[s] == SECTOR_REPLAY_WAIT &&
          sector_has_ap[s] && !sector_ap_clean[s];
      erase_owned[s] = erase_busy && erase_slot == 2'(s);
    end
    for (int s = int'(LLR_SLOTS) - 1; s >= 0; s--) begin
      if (erase_need_ap[s]) begin
        erase_pick_any = 1'b1;
        erase_pick = 2'(s);
        erase_pick_ap = 1'b1;
      end
    end
    for (int s = int'(LLR_SLOTS) - 1; s >= 0; s--) begin
      if (erase_need_llr[s]) begin
        erase_pick_any = 1'b1;
        erase_pick = 2'(s);
        erase_pick_ap = 1'b0;
      end
    end
    erase_start = erase_pick_any && !erase_busy && !erase_done;
  end

  // Hold the replay detector from the start until the reader has drained
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      replay_start_q <= 1'b0;
      replay_slot_q  <= '0;
      replay_zero_q  <= 1'b0;
    end else begin
      replay_start_q <= replay_start || redecode_start;
      if (replay_start) replay_slot_q <= replay_pick;
      if (redecode_start) replay_slot_q <= free_llr;
      if (replay_start || redecode_start) replay_zero_q <= redecode_start;
    end
  end

  // End a cancelled re-decode replay early
  assign replay_cut = redecode_running && redecode_cancel && replay_slot_q == redecode_slot &&
      sector_state[redecode_slot] == SECTOR_REPLAY;

  assign replay_busy = replay_start_q || replay_reader_busy ||
      (|(sector_busy & {sector_state[2] == SECTOR_REPLAY, sector_state[1] == SECTOR_REPLAY,
                        sector_state[0] == SECTOR_REPLAY}));

endmodule
