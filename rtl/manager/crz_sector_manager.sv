// Sector manager

module crz_sector_manager #(
    parameter int unsigned LANES = 8
) (
    input logic              clk,
    input logic              rst_n,
          crz_cfg_if.unit    cfg,
          crz_fmt_mgr_if.mgr fmt,
          crz_frame_if.mon   frame,
          crz_llr_if.dst     live_llr,
          crz_llr_if.dst     replay_llr,
          crz_frame_if.src   replay,
          crz_dec_job_if.mgr job,
          crz_llr_rd_if.rsp  llr_rd,
          crz_col_wr_if.dst  ext,
          crz_desc_if.mgr    desc,
          crz_retain_if.mgr  retain
);
  import crz_pkg::*;

  localparam int unsigned DEADLINE_CLOCKS = (LANES == 8) ? 14600 : 29200;
  localparam int unsigned STOP_MARGIN = 600;
  localparam int unsigned DESC_ENTRIES = 16;
  localparam int unsigned DESC_W = $clog2(DESC_ENTRIES);
  localparam int unsigned TIME_W = 16;
  localparam int unsigned ORDER_W = 8;
  localparam int unsigned REPLAY_CLOCKS = (FRAME_BITS + LANES - 1) / LANES + 400;
  localparam int unsigned MIN_DECODE_CLOCKS = 900;
  localparam int unsigned LOAD_CLOCKS = LDPC_COLS;
  localparam int unsigned ITER_CLOCKS = 540;
  localparam int unsigned MARGIN_W = 18;

  typedef enum logic [2:0] {
    SECTOR_WAIT,
    SECTOR_QUEUED,
    SECTOR_RUNNING,
    SECTOR_REPLAY_WAIT,
    SECTOR_REPLAY,
    SECTOR_SECOND_WAIT,
    SECTOR_FINAL
  } sector_state_e;

  logic chan_rst;
  logic [TIME_W-1:0] now;
  logic [ORDER_W-1:0] order_next;

  // Sector table, indexed by LLR slot
  logic [LLR_SLOTS-1:0] sector_busy;
  sector_state_e [LLR_SLOTS-1:0] sector_state;
  logic [LLR_SLOTS-1:0][1:0] sector_sample;
  logic [LLR_SLOTS-1:0][TIME_W-1:0] sector_stop;
  logic [LLR_SLOTS-1:0] sector_expired;
  logic [LLR_SLOTS-1:0] sector_full;
  logic [LLR_SLOTS-1:0] sector_recorded;
  logic [LLR_SLOTS-1:0] sector_discard;
  logic [LLR_SLOTS-1:0][ORDER_W-1:0] sector_order;
  logic [LLR_SLOTS-1:0] sector_has_out;
  logic [LLR_SLOTS-1:0] sector_out;
  logic [LLR_SLOTS-1:0][DESC_W-1:0] sector_desc;
  logic [LLR_SLOTS-1:0][13:0] sector_erased;
  crz_ctx_t [LLR_SLOTS-1:0] sector_ctx;
  logic [LLR_SLOTS-1:0] sector_second;
  logic [LLR_SLOTS-1:0] sector_has_ap;
  logic [LLR_SLOTS-1:0] sector_ap;
  logic [LLR_SLOTS-1:0][ITER_W-1:0] sector_iters;
  logic [LLR_SLOTS-1:0][15:0] sector_corrected;
  logic signed [LLR_SLOTS-1:0][MARGIN_W-1:0] sector_margin;
  logic [APRIORI_SLOTS-1:0] ap_busy;
  logic ap_free_any;
  logic ap_free;
  logic [MARGIN_W-1:0] first_need;
  logic first_ext;
  logic replay_busy;
  logic replay_start;
  logic replay_pick_any;
  logic [1:0] replay_pick;
  logic replay_drop;
  logic sample_en;
  logic [$clog2((FRAME_BITS+LANES-1)/LANES)-1:0] sample_addr;
  logic [LANES-1:0][EQ_W:0] sample_data;
  logic [1:0] replay_sample;
  logic sample_collision;
  logic ap_collision;
  logic done_replay;
  logic finish;
  logic [1:0] finish_slot;
  logic finish_ok;
  logic [ITER_W-1:0] finish_iters;
  logic [15:0] finish_corrected;
  logic finish_retain;
  logic replay_start_q;
  logic [1:0] replay_slot_q;
  logic replay_reader_busy;

  logic [SAMPLE_SLOTS-1:0] sample_busy;
  logic [OUTPUT_SLOTS-1:0] out_busy;

  // Grants waiting for their record
  logic [LLR_SLOTS-1:0][1:0] capture_slot;
  logic [1:0] capture_count;

  // Allocation
  logic free_llr_any;
  logic [1:0] free_llr;
  logic free_sample_any;
  logic [1:0] free_sample;

  // Scheduling
  logic [LLR_SLOTS-1:0] ready;
  logic [LLR_SLOTS-1:0] runnable;
  logic expire_any;
  logic [1:0] expire_pick;
  logic finish_data;
  logic finish_second;
  logic [LLR_SLOTS-1:0] pending;
  logic oldest_any;
  logic [1:0] oldest;
  logic pick_any;
  logic [1:0] pick;
  logic out_free_any;
  logic out_free;
  logic out_allowed;
  logic ready_seen;
  logic [1:0] offer_slot;
  logic pick_redecode;
  logic port_hold;

  // Retained slot
  logic retained_valid;
  logic [1:0] retained_sample;
  logic [13:0] retained_erased;

  // Re-decode of the retained slot
  logic redecode_accepted;
  logic redecode_running;
  logic [1:0] redecode_slot;
  logic redecode_cancel;
  logic redecode_abandon;
  logic redecode_start;
  logic redecode_stop;
  logic redecode_ready;
  logic redecode_push;
  logic redecode_push_taken;
  logic redecode_result;
  logic redecode_drop;
  logic redecode_drop_slot;
  logic retain_release;
  crz_desc_t redecode_desc;
  crz_ctx_t redecode_ctx;
  logic [LLR_SLOTS-1:0] is_redecode;
  logic replay_zero_q;
  logic replay_cut;
  logic done_redecode;

  // Buffer traffic
  logic [1:0] info_we;
  logic [1:0][1:0] info_slot;
  logic [1:0][7:0] info_col;
  logic [1:0][LDPC_Z-1:0][LLR_W-1:0] info_data;
  logic [1:0] parity_we;
  logic [1:0][1:0] parity_slot;
  logic [1:0][3:0] parity_col;
  logic [1:0][LDPC_Z-1:0][LLR_W-1:0] parity_data;
  logic [1:0] fill_done;
  logic [1:0][1:0] fill_slot;
  logic llr_collision;

  // Descriptor queue
  logic desc_push;
  logic desc_push_complete;
  crz_desc_t desc_push_value;
  logic [DESC_W-1:0] desc_push_index;
  logic desc_full;
  logic desc_fill;
  logic [DESC_W-1:0] desc_fill_index;
  crz_desc_t desc_fill_value;

  // Erasure pointers
  crz_erase_range_t [LLR_SLOTS-1:0][ERASE_RANGES-1:0] sector_ranges;
  logic [LLR_SLOTS-1:0][4:0] sector_range_count;
  logic [LLR_SLOTS-1:0] sector_clean;
  logic [LLR_SLOTS-1:0] sector_ap_clean;
  crz_erase_range_t [ERASE_RANGES-1:0] retained_ranges;
  logic [4:0] retained_range_count;
  logic [LLR_SLOTS-1:0] erase_need_llr;
  logic [LLR_SLOTS-1:0] erase_need_ap;
  logic erase_pick_any;
  logic [1:0] erase_pick;
  logic erase_pick_ap;
  logic erase_start;
  logic erase_busy;
  logic [1:0] erase_slot;
  logic erase_ap;
  logic erase_done;
  logic erase_mem_en;
  logic erase_mem_we;
  logic [LDPC_COL_W-1:0] erase_mem_col;
  logic [LDPC_Z-1:0][LLR_W-1:0] erase_mem_wdata;
  logic [LDPC_Z-1:0][LLR_W-1:0] erase_llr_rdata;
  logic [LDPC_Z-1:0][LLR_W-1:0] erase_ap_rdata;
  logic [LLR_SLOTS-1:0] erase_owned;

  // Final result of a decode
  logic done_final;
  logic [1:0] done_slot;
  logic done_owned;

  assign chan_rst = cfg.chan_rst;

  // Pick the lowest free slots
  always_comb begin
    free_llr_any = 1'b0;
    free_llr = '0;
    for (int s = int'(LLR_SLOTS) - 1; s >= 0; s--) begin
      if (!sector_busy[s]) begin
        free_llr_any = 1'b1;
        free_llr = 2'(s);
      end
    end
    free_sample_any = 1'b0;
    free_sample = '0;
    for (int s = int'(SAMPLE_SLOTS) - 1; s >= 0; s--) begin
      if (!sample_busy[s] && !(retained_valid && retained_sample == 2'(s))) begin
        free_sample_any = 1'b1;
        free_sample = 2'(s);
      end
    end
  end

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
      if (runnable[s] && (!pick_any || $signed(sector_stop[s] - sector_stop[pick]) < 0)) begin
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

  // Time left before each stop, and what a first pass with a replay needs
  always_comb begin
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      sector_margin[s] = sector_expired[s] ? -MARGIN_W'(1) :
          MARGIN_W'($signed(sector_stop[s] - now));
    end
    ap_free_any = ap_busy != '1;
    ap_free = ap_busy[0];
    first_need = MARGIN_W'(LOAD_CLOCKS + REPLAY_CLOCKS + MIN_DECODE_CLOCKS) +
        MARGIN_W'(ITER_CLOCKS) * MARGIN_W'(pick_cap(pick));
    first_ext = ap_free_any && (sector_state[pick] == SECTOR_WAIT) && !pick_redecode &&
        (sector_margin[pick] >= $signed(first_need));
  end

  function automatic logic [ITER_W-1:0] pick_cap(input logic [1:0] slot);
    if (sector_state[slot] == SECTOR_SECOND_WAIT) begin
      return (sector_ctx[slot].retry == RETRY_EXTENDED) ? sector_ctx[slot].dec.cap_second_ext :
          sector_ctx[slot].dec.cap_second;
    end
    return (sector_ctx[slot].retry == RETRY_EXTENDED) ? sector_ctx[slot].dec.cap_first_ext :
        sector_ctx[slot].dec.cap_first;
  endfunction

  // Decide what a finished decode leads to
  assign done_slot = job.done.llr_slot;
  assign done_owned = sector_busy[done_slot] && sector_state[done_slot] == SECTOR_RUNNING;
  assign done_final = job.done_valid && done_owned;
  assign done_redecode = done_final && is_redecode[done_slot];
  assign done_replay = done_final && !done_redecode && !job.done.syndrome_ok &&
      !sector_second[done_slot] &&
      sector_has_ap[done_slot] &&
      (sector_margin[done_slot] >= $signed(
      MARGIN_W'(REPLAY_CLOCKS + MIN_DECODE_CLOCKS)
  ));

  // Start the earliest replay that can still meet its deadline
  always_comb begin
    replay_pick_any = 1'b0;
    replay_pick = '0;
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      if (sector_busy[s] && sector_state[s] == SECTOR_REPLAY_WAIT && sector_ap_clean[s] &&
          (!replay_pick_any || $signed(
              sector_stop[s] - sector_stop[replay_pick]
          ) < 0)) begin
        replay_pick_any = 1'b1;
        replay_pick = 2'(s);
      end
    end
    replay_start = replay_pick_any && !replay_busy && !done_final && !redecode_start &&
        (sector_margin[replay_pick] >= $signed(MARGIN_W'(REPLAY_CLOCKS + MIN_DECODE_CLOCKS)));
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

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      now <= '0;
      order_next <= '0;
      sector_busy <= '0;
      sector_state <= {LLR_SLOTS{SECTOR_WAIT}};
      sector_sample <= '0;
      sector_stop <= '0;
      sector_expired <= '0;
      sector_full <= '0;
      sector_recorded <= '0;
      sector_discard <= '0;
      sector_order <= '0;
      sector_has_out <= '0;
      sector_out <= '0;
      sector_desc <= '0;
      sector_erased <= '0;
      sector_ctx <= '0;
      sector_second <= '0;
      sector_has_ap <= '0;
      sector_ap <= '0;
      sector_iters <= '0;
      sector_corrected <= '0;
      ap_busy <= '0;
      replay_sample <= '0;
      sample_busy <= '0;
      out_busy <= '0;
      capture_slot <= '0;
      capture_count <= '0;
      fmt.alloc_ack <= 1'b0;
      fmt.alloc_ok <= 1'b0;
      fmt.alloc_llr_slot <= '0;
      job.req_valid <= 1'b0;
      job.req <= '0;
      ready_seen <= 1'b0;
      offer_slot <= '0;
      redecode_running <= 1'b0;
      redecode_slot <= '0;
      redecode_cancel <= 1'b0;
      sector_ranges <= '0;
      sector_range_count <= '0;
      sector_clean <= '0;
      sector_ap_clean <= '0;
    end else begin
      now <= now + TIME_W'(1);
      fmt.alloc_ack <= fmt.alloc_req;
      fmt.alloc_ok <= 1'b0;

      // Grant a sample slot and an LLR slot
      if (fmt.alloc_req && free_llr_any && free_sample_any) begin
        fmt.alloc_ok <= 1'b1;
        fmt.alloc_llr_slot <= free_llr;
        sector_busy[free_llr] <= 1'b1;
        sector_state[free_llr] <= SECTOR_WAIT;
        sector_sample[free_llr] <= free_sample;
        sector_stop[free_llr] <= now + TIME_W'(DEADLINE_CLOCKS - STOP_MARGIN);
        sector_expired[free_llr] <= 1'b0;
        sector_full[free_llr] <= 1'b0;
        sector_recorded[free_llr] <= 1'b0;
        sector_discard[free_llr] <= 1'b0;
        sector_order[free_llr] <= order_next;
        sector_has_out[free_llr] <= 1'b0;
        sector_second[free_llr] <= 1'b0;
        sector_has_ap[free_llr] <= 1'b0;
        sector_iters[free_llr] <= '0;
        sector_corrected[free_llr] <= '0;
        sector_clean[free_llr] <= 1'b0;
        sample_busy[free_sample] <= 1'b1;
        order_next <= order_next + ORDER_W'(1);
        capture_slot[capture_count] <= free_llr;
      end

      // Keep the context of each frame
      if (frame.valid && frame.first) sector_ctx[frame.llr_slot] <= frame.ctx;

      // Mark stop times that have passed
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        if (sector_busy[s] && !is_redecode[s] && $signed(now - sector_stop[s]) >= 0) begin
          sector_expired[s] <= 1'b1;
        end
      end

      // Hold the stop time of a waiting sector while the read port holds both output slots
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        if (port_hold && sector_busy[s] && sector_full[s] && sector_recorded[s] &&
            !sector_discard[s] && !sector_expired[s] && !is_redecode[s] &&
            sector_state[s] == SECTOR_WAIT && !sector_has_out[s]) begin
          sector_stop[s] <= sector_stop[s] + TIME_W'(1);
        end
      end

      // Note full LLR slots
      for (int w = 0; w < 2; w++) begin
        if (fill_done[w] && sector_busy[fill_slot[w]]) begin
          sector_full[fill_slot[w]] <= 1'b1;
          if (sector_discard[fill_slot[w]]) sector_busy[fill_slot[w]] <= 1'b0;
        end
      end

      // Pair captured records with their grants
      if (fmt.rec_valid && fmt.rec_captured && capture_count != '0) begin
        if (fmt.rec_has_data) begin
          sector_recorded[capture_slot[0]] <= 1'b1;
          sector_desc[capture_slot[0]] <= desc_push_index;
          sector_erased[capture_slot[0]] <= fmt.rec_erased_bits;
          sector_ranges[capture_slot[0]] <= fmt.rec_ranges;
          sector_range_count[capture_slot[0]] <= fmt.rec_range_count;
          sector_clean[capture_slot[0]] <= fmt.rec_range_count == '0;
        end else begin
          sector_discard[capture_slot[0]] <= 1'b1;
          sample_busy[sector_sample[capture_slot[0]]] <= 1'b0;
          if (sector_full[capture_slot[0]]) sector_busy[capture_slot[0]] <= 1'b0;
        end
      end
      begin
        logic pop;
        logic add;
        pop = fmt.rec_valid && fmt.rec_captured && capture_count != '0;
        add = fmt.alloc_req && free_llr_any && free_sample_any;
        if (pop) begin
          capture_slot[0] <= capture_slot[1];
          capture_slot[1] <= capture_slot[2];
          if (add) capture_slot[capture_count-2'd1] <= free_llr;
        end
        capture_count <= capture_count + 2'(add) - 2'(pop);
      end

      // Offer the chosen job with an output slot once the decoder can take one
      ready_seen <= job.req_ready && !(job.req_valid && job.req_ready);
      if (!job.req_valid && ready_seen && pick_any && out_allowed) begin
        offer_slot <= pick;
        job.req_valid <= 1'b1;
        job.req.seq <= sector_ctx[pick].seq;
        job.req.llr_slot <= pick;
        job.req.out_slot <= sector_has_out[pick] ? sector_out[pick] : out_free;
        job.req.ap_slot <= ap_free;
        job.req.second <= sector_state[pick] == SECTOR_SECOND_WAIT;
        job.req.write_ext <= first_ext;
        job.req.cap <= pick_cap(pick);
        sector_state[pick] <= SECTOR_QUEUED;
        if (!sector_has_out[pick]) begin
          sector_has_out[pick] <= 1'b1;
          sector_out[pick] <= out_free;
          out_busy[out_free] <= 1'b1;
        end
        if (first_ext) begin
          sector_ap_clean[pick] <= sector_range_count[pick] == '0;
          sector_has_ap[pick] <= 1'b1;
          sector_ap[pick] <= ap_free;
          ap_busy[ap_free] <= 1'b1;
        end
      end
      if (job.req_valid && job.req_ready) begin
        job.req_valid <= 1'b0;
        sector_state[offer_slot] <= SECTOR_RUNNING;
      end

      // Queue a replay after a failed first pass
      if (done_final) begin
        sector_iters[done_slot] <= job.done.iters;
        sector_corrected[done_slot] <= job.done.corrected_bits;
        if (done_replay) sector_state[done_slot] <= SECTOR_REPLAY_WAIT;
      end

      // Start the replay into the same LLR slot
      if (replay_start) begin
        sector_state[replay_pick] <= SECTOR_REPLAY;
        sector_full[replay_pick] <= 1'b0;
        sector_clean[replay_pick] <= sector_range_count[replay_pick] == '0;
        sector_second[replay_pick] <= 1'b1;
        replay_sample <= sector_sample[replay_pick];
      end
      if (fill_done[1] && sector_busy[fill_slot[1]] && !sector_discard[fill_slot[1]] &&
          sector_state[fill_slot[1]] == SECTOR_REPLAY) begin
        if (is_redecode[fill_slot[1]]) begin
          sector_state[fill_slot[1]] <= SECTOR_WAIT;
        end else begin
          sector_state[fill_slot[1]]  <= SECTOR_SECOND_WAIT;
          sector_has_ap[fill_slot[1]] <= 1'b0;
          if (sector_has_ap[fill_slot[1]]) ap_busy[sector_ap[fill_slot[1]]] <= 1'b0;
        end
      end

      // Start a re-decode run between live sectors
      if (redecode_start) begin
        redecode_running <= 1'b1;
        redecode_slot <= free_llr;
        redecode_cancel <= 1'b0;
        sector_busy[free_llr] <= 1'b1;
        sector_state[free_llr] <= SECTOR_REPLAY;
        sector_sample[free_llr] <= retained_sample;
        sector_expired[free_llr] <= 1'b0;
        sector_full[free_llr] <= 1'b0;
        sector_recorded[free_llr] <= 1'b1;
        sector_discard[free_llr] <= 1'b0;
        sector_has_out[free_llr] <= 1'b0;
        sector_second[free_llr] <= 1'b0;
        sector_has_ap[free_llr] <= 1'b0;
        sector_iters[free_llr] <= '0;
        sector_corrected[free_llr] <= '0;
        sector_erased[free_llr] <= retained_erased;
        sector_ranges[free_llr] <= retained_ranges;
        sector_range_count[free_llr] <= retained_range_count;
        sector_clean[free_llr] <= retained_range_count == '0;
        sector_ctx[free_llr] <= redecode_ctx;
        replay_sample <= retained_sample;
      end

      // Cancel a re-decode run for a live grant or a release
      if (redecode_stop) begin
        redecode_cancel <= 1'b1;
        if (sector_state[redecode_slot] == SECTOR_REPLAY) sector_discard[redecode_slot] <= 1'b1;
        if (sector_state[redecode_slot] == SECTOR_WAIT && !erase_owned[redecode_slot]) begin
          sector_busy[redecode_slot] <= 1'b0;
        end
      end
      if (redecode_running && redecode_cancel && !sector_busy[redecode_slot]) begin
        redecode_running <= 1'b0;
        redecode_cancel  <= 1'b0;
      end

      // Close a re-decode run when its job ends
      if (done_redecode) begin
        sector_busy[done_slot] <= 1'b0;
        sector_state[done_slot] <= SECTOR_FINAL;
        redecode_running <= 1'b0;
        redecode_cancel <= 1'b0;
        if (redecode_cancel || redecode_abandon) out_busy[sector_out[done_slot]] <= 1'b0;
      end

      // Close a sector and free its slots
      if (finish) begin
        sector_state[finish_slot] <= SECTOR_FINAL;
        sector_busy[finish_slot]  <= 1'b0;
        if (sector_has_ap[finish_slot]) ap_busy[sector_ap[finish_slot]] <= 1'b0;
        sector_has_ap[finish_slot] <= 1'b0;
        sample_busy[sector_sample[finish_slot]] <= 1'b0;
      end

      // Note a finished erase pass
      if (erase_done) begin
        if (erase_ap) sector_ap_clean[erase_slot] <= 1'b1;
        else sector_clean[erase_slot] <= 1'b1;
        if (is_redecode[erase_slot] && redecode_cancel && !erase_ap) begin
          sector_busy[erase_slot] <= 1'b0;
        end
      end

      // Return output slots
      if (desc.free_valid && out_busy[desc.free_slot]) out_busy[desc.free_slot] <= 1'b0;

      // Free the output slot of a result dropped by a release
      if (redecode_drop) out_busy[redecode_drop_slot] <= 1'b0;
    end
  end

  // Decide on a re-decode command, its start and its cancellation
  assign redecode_start = redecode_accepted && !redecode_abandon && !redecode_running &&
      !redecode_push && retained_valid && sector_busy == '0 && !replay_busy && !fmt.alloc_req;
  assign redecode_stop = redecode_running && !redecode_cancel &&
      ((fmt.alloc_req && free_llr_any && free_sample_any) ||
       retain_release || redecode_abandon);
  assign redecode_ready = redecode_running && !redecode_cancel &&
      sector_busy[redecode_slot] && sector_full[redecode_slot] &&
      sector_state[redecode_slot] == SECTOR_WAIT;

  always_comb begin
    is_redecode = '0;
    if (redecode_running) is_redecode[redecode_slot] = 1'b1;
  end

  function automatic crz_desc_t redecode_fill(input logic [1:0] slot);
    crz_desc_t value;
    value = '0;
    value.seq = sector_ctx[slot].seq;
    value.zone = sector_ctx[slot].zone;
    value.has_data = 1'b1;
    value.out_slot = sector_out[slot];
    value.result = job.done.syndrome_ok ? RESULT_GOOD : RESULT_UNCORRECTABLE;
    value.syndrome_ok = job.done.syndrome_ok;
    value.global_iters = 2'd1;
    value.local_iters = job.done.iters;
    value.erased_bits = sector_erased[slot];
    value.corrected_bits = job.done.corrected_bits;
    value.retained = 1'b1;
    return value;
  endfunction

  // Both output slots wait for the read port and no sector in flight holds one
  assign port_hold = (out_busy == '1) && ((sector_busy & sector_has_out) == '0);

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

  crz_manager_erase u_erase (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (chan_rst),
      .start       (erase_start),
      .start_slot  (erase_pick),
      .start_ap    (erase_pick_ap),
      .start_count (sector_range_count[erase_pick]),
      .start_ranges(sector_ranges[erase_pick]),
      .busy        (erase_busy),
      .slot        (erase_slot),
      .ap          (erase_ap),
      .done        (erase_done),
      .mem_en      (erase_mem_en),
      .mem_we      (erase_mem_we),
      .mem_col     (erase_mem_col),
      .mem_wdata   (erase_mem_wdata),
      .mem_rdata   (erase_ap ? erase_ap_rdata : erase_llr_rdata)
  );

  // Build descriptors
  always_comb begin
    desc_push = fmt.rec_valid;
    desc_push_complete = !(fmt.rec_captured && fmt.rec_has_data && capture_count != '0);
    desc_push_value = '0;
    desc_push_value.seq = fmt.rec_seq;
    desc_push_value.zone = fmt.rec_zone;
    desc_push_value.result = fmt.rec_result;

    // Abort a captured record that has no grant to pair with
    if (fmt.rec_captured && capture_count == '0) desc_push_value.result = RESULT_ABORTED;

    // Push a finished re-decode in a clock without a record
    if (redecode_push_taken) begin
      desc_push = 1'b1;
      desc_push_complete = 1'b1;
      desc_push_value = redecode_desc;
    end

    desc_fill = finish;
    desc_fill_index = sector_desc[finish_slot];
    desc_fill_value = '0;
    desc_fill_value.seq = sector_ctx[finish_slot].seq;
    desc_fill_value.zone = sector_ctx[finish_slot].zone;
    desc_fill_value.has_data = finish_data;
    desc_fill_value.out_slot = finish_data && sector_out[finish_slot];
    desc_fill_value.result = finish_ok ? RESULT_GOOD : RESULT_UNCORRECTABLE;
    desc_fill_value.syndrome_ok = finish_ok;
    desc_fill_value.global_iters = !finish_data ? 2'd0 : (finish_second ? 2'd2 : 2'd1);
    desc_fill_value.local_iters = finish_iters;
    desc_fill_value.erased_bits = sector_erased[finish_slot];
    desc_fill_value.corrected_bits = finish_corrected;
    desc_fill_value.retained = finish_retain;
  end

  crz_manager_desc #(
      .ENTRIES(DESC_ENTRIES)
  ) u_desc (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (chan_rst),
      .push         (desc_push),
      .push_complete(desc_push_complete),
      .push_desc    (desc_push_value),
      .push_index   (desc_push_index),
      .full         (desc_full),
      .fill         (desc_fill),
      .fill_index   (desc_fill_index),
      .fill_desc    (desc_fill_value),
      .out_valid    (desc.valid),
      .out_desc     (desc.desc),
      .out_ready    (desc.ready)
  );

  // Stop jobs at their stop time, and a cancelled re-decode at once
  always_comb begin
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      job.stop_slots[s] = sector_busy[s] && sector_state[s] == SECTOR_RUNNING &&
          (sector_expired[s] || (is_redecode[s] && redecode_cancel));
    end
  end
  assign job.stop = |job.stop_slots;

  // Write LLRs in codeword order
  crz_manager_llr_write #(
      .LANES(LANES)
  ) u_live_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (chan_rst),
      .llr        (live_llr),
      .info_we    (info_we[0]),
      .info_slot  (info_slot[0]),
      .info_col   (info_col[0]),
      .info_data  (info_data[0]),
      .parity_we  (parity_we[0]),
      .parity_slot(parity_slot[0]),
      .parity_col (parity_col[0]),
      .parity_data(parity_data[0]),
      .done       (fill_done[0]),
      .done_slot  (fill_slot[0])
  );

  crz_manager_llr_write #(
      .LANES(LANES)
  ) u_replay_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (chan_rst),
      .llr        (replay_llr),
      .info_we    (info_we[1]),
      .info_slot  (info_slot[1]),
      .info_col   (info_col[1]),
      .info_data  (info_data[1]),
      .parity_we  (parity_we[1]),
      .parity_slot(parity_slot[1]),
      .parity_col (parity_col[1]),
      .parity_data(parity_data[1]),
      .done       (fill_done[1]),
      .done_slot  (fill_slot[1])
  );

  crz_manager_llr_buffer u_llr (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_info_we    (info_we),
      .write_info_slot  (info_slot),
      .write_info_col   (info_col),
      .write_info_data  (info_data),
      .write_parity_we  (parity_we),
      .write_parity_slot(parity_slot),
      .write_parity_col (parity_col),
      .write_parity_data(parity_data),
      .rd               (llr_rd),
      .erase_en         (erase_mem_en && !erase_ap),
      .erase_we         (erase_mem_we),
      .erase_slot       (erase_slot),
      .erase_col        (erase_mem_col),
      .erase_wdata      (erase_mem_wdata),
      .erase_rdata      (erase_llr_rdata),
      .collision        (llr_collision)
  );

  crz_manager_samples #(
      .LANES(LANES)
  ) u_samples (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (chan_rst),
      .frame     (frame),
      .frame_slot(sector_sample[frame.llr_slot]),
      .read_en   (sample_en),
      .read_slot (replay_sample),
      .read_addr (sample_addr),
      .read_data (sample_data),
      .collision (sample_collision)
  );

  crz_manager_replay #(
      .LANES(LANES)
  ) u_replay (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (chan_rst),
      .ext           (ext),
      .start         (replay_start_q),
      .start_llr_slot(replay_slot_q),
      .start_ap_slot (sector_ap[replay_slot_q]),
      .start_zero_ap (replay_zero_q),
      .start_ctx     (sector_ctx[replay_slot_q]),
      .cut           (replay_cut),
      .busy          (replay_reader_busy),
      .sample_en     (sample_en),
      .sample_addr   (sample_addr),
      .sample_data   (sample_data),
      .replay        (replay),
      .erase_en      (erase_mem_en && erase_ap),
      .erase_we      (erase_mem_we),
      .erase_slot    (sector_ap[erase_slot]),
      .erase_col     (erase_mem_col),
      .erase_wdata   (erase_mem_wdata),
      .erase_rdata   (erase_ap_rdata),
      .collision     (ap_collision)
  );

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

  // Keep the retained slot and take re-decode commands
  assign redecode_result = done_redecode && !redecode_cancel && !redecode_abandon;
  assign redecode_push_taken = redecode_push && !fmt.rec_valid && !desc_full && !redecode_abandon;

  crz_manager_retain u_retain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chan_rst            (chan_rst),
      .cfg                 (cfg),
      .retain              (retain),
      .keep                (finish && finish_retain),
      .keep_sample         (sector_sample[finish_slot]),
      .keep_seq            (sector_ctx[finish_slot].seq),
      .keep_erased         (sector_erased[finish_slot]),
      .keep_range_count    (sector_range_count[finish_slot]),
      .keep_ranges         (sector_ranges[finish_slot]),
      .running             (redecode_running),
      .result              (redecode_result),
      .result_desc         (redecode_fill(done_slot)),
      .push_taken          (redecode_push_taken),
      .retained_valid      (retained_valid),
      .retained_sample     (retained_sample),
      .retained_erased     (retained_erased),
      .retained_range_count(retained_range_count),
      .retained_ranges     (retained_ranges),
      .accepted            (redecode_accepted),
      .abandon             (redecode_abandon),
      .release_now         (retain_release),
      .ctx                 (redecode_ctx),
      .push                (redecode_push),
      .push_desc           (redecode_desc),
      .drop                (redecode_drop),
      .drop_slot           (redecode_drop_slot)
  );

endmodule
