// Decoder job scheduler

module crz_manager_scheduler
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    crz_manager_table_if.scheduler sector_table,
    crz_dec_job_if.mgr job,
    input logic alloc_req,
    input logic retained_valid,
    input logic redecode_accepted,
    input logic redecode_abandon,
    input logic redecode_push,
    input logic retain_release,
    input logic replay_reader_busy,
    input logic erase_busy,
    input logic [1:0] erase_slot,
    input logic erase_done,
    output logic replay_start_q,
    output logic [1:0] replay_slot_q,
    output logic replay_zero_q,
    output logic replay_cut,
    output logic redecode_running,
    output logic redecode_result,
    output logic finish_ok,
    output logic [ITER_W-1:0] finish_iters,
    output logic [15:0] finish_corrected,
    output logic finish_data,
    output logic finish_second,
    output logic finish_retain,
    output logic erase_start,
    output logic [1:0] erase_pick,
    output logic erase_pick_ap
);

  localparam int unsigned REPLAY_CLOCKS = replay_clocks(LANES);
  localparam logic signed [MARGIN_W-1:0] REPLAY_NEED = MARGIN_W'(REPLAY_CLOCKS + MIN_DECODE_CLOCKS);

  // An element of a signed packed array reads unsigned, so every margin compare casts it
  logic [SLOTS-1:0][MARGIN_W-1:0] sector_margin;
  logic [SLOTS-1:0] first_fits;
  logic signed [MARGIN_W-1:0] done_margin;
  logic ap_free_any;
  logic replay_busy;
  logic [SLOTS-1:0] replaying;
  logic replay_pick_any;
  logic replay_drop;
  logic done_owned;
  logic ready_seen;

  // Scheduling
  logic [SLOTS-1:0] ready;
  logic [SLOTS-1:0] runnable;
  logic expire_any;
  logic [1:0] expire_pick;
  logic [SLOTS-1:0] pending;
  logic oldest_any;
  logic [1:0] oldest;
  logic pick_any;
  logic out_free_any;
  logic out_allowed;
  logic pick_redecode;
  logic redecode_ready;

  // Erase passes
  logic [SLOTS-1:0] erase_need_llr;
  logic [SLOTS-1:0] erase_need_ap;
  logic erase_pick_any;

  // Find the oldest sector without a final result
  always_comb begin
    oldest_any = 1'b0;
    oldest = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      pending[s] = sector_table.sector_busy[s] && sector_table.sector_state[s] != SECTOR_FINAL &&
          !sector_table.sector_discard[s] &&
          !sector_table.is_redecode[s];
      if (pending[s] && (!oldest_any || $signed(
              sector_table.sector_order[s] - sector_table.sector_order[oldest]
          ) < 0)) begin
        oldest_any = 1'b1;
        oldest = 2'(s);
      end
    end
  end

  // Choose the earliest deadline among the ready jobs that can get an output slot
  always_comb begin
    pick_any = 1'b0;
    sector_table.pick = '0;
    out_free_any = sector_table.out_busy != '1;
    sector_table.out_free = sector_table.out_busy[0];
    for (int s = 0; s < int'(SLOTS); s++) begin
      ready[s] = sector_table.sector_busy[s] && sector_table.sector_full[s] &&
          sector_table.sector_recorded[s] && !sector_table.sector_discard[s] &&
          !sector_table.sector_expired[s] && !sector_table.is_redecode[s] &&
          sector_table.sector_clean[s] &&
          (sector_table.sector_state[s] == SECTOR_WAIT ||
              sector_table.sector_state[s] == SECTOR_SECOND_WAIT);
      runnable[s] = ready[s] && (sector_table.sector_has_out[s] || (out_free_any &&
          ((oldest_any && oldest == 2'(s)) || (oldest_any && sector_table.sector_has_out[oldest]) ||
           (sector_table.out_busy == '0))));
      if (runnable[s] && (!pick_any || sector_table.stop_before[s][sector_table.pick])) begin
        pick_any = 1'b1;
        sector_table.pick = 2'(s);
      end
    end

    // Give the decoder to a re-decode only when no live job is ready
    pick_redecode = 1'b0;
    if (!pick_any && redecode_ready && !sector_table.redecode_stop && out_free_any) begin
      pick_any = 1'b1;
      sector_table.pick = sector_table.redecode_slot;
      pick_redecode = 1'b1;
    end
    out_allowed = pick_any;
  end

  // Time left before each stop, and whether a first pass still leaves room for a replay
  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      sector_margin[s] = sector_table.sector_expired[s] ? -MARGIN_W'(1) :
          MARGIN_W'($signed(sector_table.sector_left[s]));
      first_fits[s] = $signed(sector_margin[s]) >= $signed(sector_table.sector_need[s]);
    end
    ap_free_any = sector_table.ap_busy != '1;
    sector_table.ap_free = sector_table.ap_busy[0];
    sector_table.first_ext = ap_free_any &&
        (sector_table.sector_state[sector_table.pick] == SECTOR_WAIT) && !pick_redecode &&
        first_fits[sector_table.pick];
  end

  function automatic logic [ITER_W-1:0] pick_cap(input logic [1:0] slot);
    if (sector_table.sector_state[slot] == SECTOR_SECOND_WAIT) begin
      return (sector_table.sector_ctx[slot].retry == RETRY_EXTENDED) ?
          sector_table.sector_ctx[slot].dec.cap_second_ext :
          sector_table.sector_ctx[slot].dec.cap_second;
    end
    return (sector_table.sector_ctx[slot].retry == RETRY_EXTENDED) ?
        sector_table.sector_ctx[slot].dec.cap_first_ext :
        sector_table.sector_ctx[slot].dec.cap_first;
  endfunction

  // Offer the chosen job once the decoder can take one
  assign sector_table.offer = !job.req_valid && ready_seen && pick_any && out_allowed;
  assign sector_table.taken = job.req_valid && job.req_ready;

  // Decide what a finished decode leads to
  assign sector_table.done_slot = job.done.llr_slot;
  assign done_owned = sector_table.sector_busy[sector_table.done_slot] &&
      sector_table.sector_state[sector_table.done_slot] == SECTOR_RUNNING;
  assign sector_table.done_final = job.done_valid && done_owned;
  assign sector_table.done_redecode = sector_table.done_final &&
      sector_table.is_redecode[sector_table.done_slot];
  assign done_margin = sector_margin[sector_table.done_slot];
  assign sector_table.done_replay = sector_table.done_final && !sector_table.done_redecode &&
      !job.done.syndrome_ok &&
      !sector_table.sector_second[sector_table.done_slot] &&
      sector_table.sector_has_ap[sector_table.done_slot] && done_margin >= REPLAY_NEED;

  // Start the earliest replay that can still meet its deadline
  always_comb begin
    replay_pick_any = 1'b0;
    sector_table.replay_pick = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (sector_table.sector_busy[s] && sector_table.sector_state[s] == SECTOR_REPLAY_WAIT &&
          sector_table.sector_ap_clean[s] &&
          (!replay_pick_any || sector_table.stop_before[s][sector_table.replay_pick])) begin
        replay_pick_any = 1'b1;
        sector_table.replay_pick = 2'(s);
      end
    end
    sector_table.replay_start = replay_pick_any && !replay_busy && !sector_table.done_final &&
        !sector_table.redecode_start &&
        $signed(sector_margin[sector_table.replay_pick]) >= REPLAY_NEED;
    replay_drop = replay_pick_any && !replay_busy && !sector_table.done_final &&
        !sector_table.replay_start;
  end

  // Close a waiting sector whose stop time has passed, so that it frees its LLR slot
  always_comb begin
    expire_any  = 1'b0;
    expire_pick = '0;
    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      if (sector_table.sector_busy[s] && sector_table.sector_expired[s] &&
          sector_table.sector_full[s] && sector_table.sector_recorded[s] &&
          !sector_table.sector_discard[s] && !sector_table.erase_owned[s] &&
              (sector_table.sector_state[s] == SECTOR_WAIT ||
                                 sector_table.sector_state[s] == SECTOR_REPLAY_WAIT ||
                                 sector_table.sector_state[s] == SECTOR_SECOND_WAIT)) begin
        expire_any  = 1'b1;
        expire_pick = 2'(s);
      end
    end
  end

  // Close a sector with its last result
  always_comb begin
    sector_table.finish = 1'b0;
    sector_table.finish_slot = sector_table.done_slot;
    finish_ok = job.done.syndrome_ok;
    finish_iters = job.done.iters;
    finish_corrected = job.done.corrected_bits;
    finish_data = 1'b1;
    finish_second = sector_table.sector_second[sector_table.done_slot];
    if (sector_table.done_final && !sector_table.done_replay && !sector_table.done_redecode) begin
      sector_table.finish = 1'b1;
    end else if (replay_drop) begin
      sector_table.finish = 1'b1;
      sector_table.finish_slot = sector_table.replay_pick;
      finish_ok = 1'b0;
      finish_iters = sector_table.sector_iters[sector_table.replay_pick];
      finish_corrected = sector_table.sector_corrected[sector_table.replay_pick];
      finish_second = 1'b0;
    end else if (expire_any && !(sector_table.done_final && !sector_table.done_redecode)) begin
      sector_table.finish = 1'b1;
      sector_table.finish_slot = expire_pick;
      finish_ok = 1'b0;
      finish_iters = sector_table.sector_iters[expire_pick];
      finish_corrected = sector_table.sector_corrected[expire_pick];
      finish_data = sector_table.sector_has_out[expire_pick];
      finish_second = 1'b0;
    end
    finish_retain = !finish_ok && !retained_valid;
  end

  // Hold the sector_table.offer until the decoder takes it
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      job.req_valid <= 1'b0;
      job.req <= '0;
      ready_seen <= 1'b0;
      sector_table.offer_slot <= '0;
    end else begin
      ready_seen <= job.req_ready && !(job.req_valid && job.req_ready);
      if (sector_table.offer) begin
        sector_table.offer_slot <= sector_table.pick;
        job.req_valid <= 1'b1;
        job.req.seq <= sector_table.sector_ctx[sector_table.pick].seq;
        job.req.llr_slot <= sector_table.pick;
        job.req.out_slot <= sector_table.sector_has_out[sector_table.pick] ?
            sector_table.sector_out[sector_table.pick] : sector_table.out_free;
        job.req.ap_slot <= sector_table.ap_free;
        job.req.second <= sector_table.sector_state[sector_table.pick] == SECTOR_SECOND_WAIT;
        job.req.write_ext <= sector_table.first_ext;
        job.req.cap <= pick_cap(sector_table.pick);
      end
      if (sector_table.taken) job.req_valid <= 1'b0;
    end
  end

  // Stop jobs at their stop time, and a cancelled re-decode at once
  always_comb begin
    job.stop_slots = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      job.stop_slots[s] = sector_table.sector_busy[s] &&
          sector_table.sector_state[s] == SECTOR_RUNNING &&
          (sector_table.sector_expired[s] || (sector_table.is_redecode[s] &&
              sector_table.redecode_cancel));
    end
  end
  assign job.stop = |job.stop_slots;

  // Decide on a re-decode command, its start and its cancellation
  assign sector_table.redecode_start = redecode_accepted && !redecode_abandon &&
      !redecode_running &&
      !redecode_push && retained_valid && sector_table.sector_busy == '0 && !replay_busy &&
          !alloc_req;
  assign sector_table.redecode_stop = redecode_running && !sector_table.redecode_cancel &&
      (sector_table.grant || retain_release || redecode_abandon);
  assign redecode_ready = redecode_running && !sector_table.redecode_cancel &&
      sector_table.sector_busy[sector_table.redecode_slot] &&
          sector_table.sector_full[sector_table.redecode_slot] &&
          sector_table.sector_clean[sector_table.redecode_slot] &&
      sector_table.sector_state[sector_table.redecode_slot] == SECTOR_WAIT;
  assign redecode_result = sector_table.done_redecode && !sector_table.redecode_cancel &&
      !redecode_abandon;

  always_comb begin
    sector_table.is_redecode = '0;
    if (redecode_running) sector_table.is_redecode[sector_table.redecode_slot] = 1'b1;
  end

  // Track the re-decode run until its job ends or its slot is freed
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      redecode_running <= 1'b0;
      sector_table.redecode_slot <= '0;
      sector_table.redecode_cancel <= 1'b0;
    end else begin
      if (sector_table.redecode_start) begin
        redecode_running <= 1'b1;
        sector_table.redecode_slot <= sector_table.free_llr;
        sector_table.redecode_cancel <= 1'b0;
      end
      if (sector_table.redecode_stop) sector_table.redecode_cancel <= 1'b1;
      if (redecode_running && sector_table.redecode_cancel &&
          !sector_table.sector_busy[sector_table.redecode_slot]) begin
        redecode_running <= 1'b0;
        sector_table.redecode_cancel <= 1'b0;
      end
      if (sector_table.done_redecode) begin
        redecode_running <= 1'b0;
        sector_table.redecode_cancel <= 1'b0;
      end
    end
  end

  // Queue erase passes, channel LLRs first, lowest slot first. An expired sector starts no pass,
  // because expiry may close it in the clock in which the pass would start.
  always_comb begin
    erase_pick_any = 1'b0;
    erase_pick = '0;
    erase_pick_ap = 1'b0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      erase_need_llr[s] = sector_table.sector_busy[s] && sector_table.sector_full[s] &&
          sector_table.sector_recorded[s] &&
          !sector_table.sector_discard[s] && !sector_table.sector_clean[s] &&
          !sector_table.sector_expired[s] &&
              !(sector_table.is_redecode[s] && sector_table.redecode_cancel) &&
          (sector_table.sector_state[s] == SECTOR_WAIT ||
              sector_table.sector_state[s] == SECTOR_SECOND_WAIT);
      erase_need_ap[s] = sector_table.sector_busy[s] &&
          sector_table.sector_state[s] == SECTOR_REPLAY_WAIT && !sector_table.sector_expired[s] &&
          sector_table.sector_has_ap[s] && !sector_table.sector_ap_clean[s];
      sector_table.erase_owned[s] = erase_busy && erase_slot == 2'(s);
    end
    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      if (erase_need_ap[s]) begin
        erase_pick_any = 1'b1;
        erase_pick = 2'(s);
        erase_pick_ap = 1'b1;
      end
    end
    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      if (erase_need_llr[s]) begin
        erase_pick_any = 1'b1;
        erase_pick = 2'(s);
        erase_pick_ap = 1'b0;
      end
    end
    erase_start = erase_pick_any && !erase_busy && !erase_done;

    // Count a pass that starts in this clock as owning its slot, so that no release frees it
    if (erase_start) sector_table.erase_owned[erase_pick] = 1'b1;
  end

  // Hold the replay detector from the start until the reader has drained
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      replay_start_q <= 1'b0;
      replay_slot_q  <= '0;
      replay_zero_q  <= 1'b0;
    end else begin
      replay_start_q <= sector_table.replay_start || sector_table.redecode_start;
      if (sector_table.replay_start) replay_slot_q <= sector_table.replay_pick;
      if (sector_table.redecode_start) replay_slot_q <= sector_table.free_llr;
      if (sector_table.replay_start || sector_table.redecode_start)
        replay_zero_q <= sector_table.redecode_start;
    end
  end

  // End a cancelled re-decode replay early
  assign replay_cut = redecode_running && sector_table.redecode_cancel &&
      replay_slot_q == sector_table.redecode_slot &&
      sector_table.sector_state[sector_table.redecode_slot] == SECTOR_REPLAY;

  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      replaying[s] = sector_table.sector_busy[s] && sector_table.sector_state[s] == SECTOR_REPLAY;
    end
  end

  assign replay_busy = replay_start_q || replay_reader_busy || (|replaying);

endmodule
