// Sector slot table

module crz_manager_slots
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    crz_fmt_mgr_if.mgr fmt,
    crz_frame_if.mon frame,
    input logic free_valid,
    input logic free_slot,
    input logic [1:0] fill_done,
    input logic [1:0][1:0] fill_slot,
    input logic [DESC_W-1:0] desc_push_index,
    input logic rec_dropped,
    input logic retained_valid,
    input logic [1:0] retained_sample,
    input logic [13:0] retained_erased,
    input logic [4:0] retained_range_count,
    input crz_erase_range_t [ERASE_RANGES-1:0] retained_ranges,
    input crz_ctx_t redecode_ctx,
    input logic offer,
    input logic [1:0] pick,
    input logic first_ext,
    input logic out_free,
    input logic ap_free,
    input logic taken,
    input logic [1:0] offer_slot,
    input logic done_final,
    input logic done_replay,
    input logic done_redecode,
    input logic [1:0] done_slot,
    input logic [ITER_W-1:0] done_iters,
    input logic [15:0] done_corrected,
    input logic replay_start,
    input logic [1:0] replay_pick,
    input logic redecode_start,
    input logic redecode_stop,
    input logic [1:0] redecode_slot,
    input logic redecode_cancel,
    input logic redecode_abandon,
    input logic [LLR_SLOTS-1:0] is_redecode,
    input logic finish,
    input logic [1:0] finish_slot,
    input logic erase_done,
    input logic [1:0] erase_slot,
    input logic erase_ap,
    input logic [LLR_SLOTS-1:0] erase_owned,
    input logic redecode_drop,
    input logic redecode_drop_slot,
    output logic grant,
    output logic free_llr_any,
    output logic [1:0] free_llr,
    output logic [TIME_W-1:0] now,
    output logic [LLR_SLOTS-1:0] sector_busy,
    output sector_state_e [LLR_SLOTS-1:0] sector_state,
    output logic [LLR_SLOTS-1:0][1:0] sector_sample,
    output logic [LLR_SLOTS-1:0][TIME_W-1:0] sector_stop,
    output logic [LLR_SLOTS-1:0] sector_expired,
    output logic [LLR_SLOTS-1:0] sector_full,
    output logic [LLR_SLOTS-1:0] sector_recorded,
    output logic [LLR_SLOTS-1:0] sector_discard,
    output logic [LLR_SLOTS-1:0][ORDER_W-1:0] sector_order,
    output logic [LLR_SLOTS-1:0] sector_has_out,
    output logic [LLR_SLOTS-1:0] sector_out,
    output logic [LLR_SLOTS-1:0][DESC_W-1:0] sector_desc,
    output logic [LLR_SLOTS-1:0][13:0] sector_erased,
    output crz_ctx_t [LLR_SLOTS-1:0] sector_ctx,
    output logic [LLR_SLOTS-1:0] sector_second,
    output logic [LLR_SLOTS-1:0] sector_has_ap,
    output logic [LLR_SLOTS-1:0] sector_ap,
    output logic [LLR_SLOTS-1:0][ITER_W-1:0] sector_iters,
    output logic [LLR_SLOTS-1:0][15:0] sector_corrected,
    output crz_erase_range_t [LLR_SLOTS-1:0][ERASE_RANGES-1:0] sector_ranges,
    output logic [LLR_SLOTS-1:0][4:0] sector_range_count,
    output logic [LLR_SLOTS-1:0] sector_clean,
    output logic [LLR_SLOTS-1:0] sector_ap_clean,
    output logic [APRIORI_SLOTS-1:0] ap_busy,
    output logic [OUTPUT_SLOTS-1:0] out_busy,
    output logic [1:0] replay_sample,
    output logic [1:0] capture_count
);

  localparam int unsigned DEADLINE_CLOCKS = (LANES == 8) ? 14600 : 29200;

  logic [ORDER_W-1:0] order_next;
  logic [SAMPLE_SLOTS-1:0] sample_busy;
  logic free_sample_any;
  logic [1:0] free_sample;
  logic port_hold;

  // Grants waiting for their record
  logic [LLR_SLOTS-1:0][1:0] capture_slot;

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

  assign grant = fmt.alloc_req && free_llr_any && free_sample_any;

  // Both output slots wait for the read port and no sector in flight holds one
  assign port_hold = (out_busy == '1) && ((sector_busy & sector_has_out) == '0);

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
      sector_ranges <= '0;
      sector_range_count <= '0;
      sector_clean <= '0;
      sector_ap_clean <= '0;
    end else begin
      now <= now + TIME_W'(1);
      fmt.alloc_ack <= fmt.alloc_req;
      fmt.alloc_ok <= 1'b0;

      // Grant a sample slot and an LLR slot
      if (grant) begin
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

      // Pair captured records with their grants, and discard a sector whose record was dropped
      if (fmt.rec_valid && fmt.rec_captured && capture_count != '0) begin
        if (fmt.rec_has_data && !rec_dropped) begin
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
        add = grant;
        if (pop) begin
          capture_slot[0] <= capture_slot[1];
          capture_slot[1] <= capture_slot[2];
          if (add) capture_slot[capture_count-2'd1] <= free_llr;
        end
        capture_count <= capture_count + 2'(add) - 2'(pop);
      end

      // Reserve the output and a-priori slots of an offered job
      if (offer) begin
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
      if (taken) sector_state[offer_slot] <= SECTOR_RUNNING;

      // Queue a replay after a failed first pass
      if (done_final) begin
        sector_iters[done_slot] <= done_iters;
        sector_corrected[done_slot] <= done_corrected;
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

      // Load the retained sector for a re-decode run
      if (redecode_start) begin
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

      // Release the slot of a cancelled re-decode run
      if (redecode_stop) begin
        if (sector_state[redecode_slot] == SECTOR_REPLAY) sector_discard[redecode_slot] <= 1'b1;
        if (sector_state[redecode_slot] == SECTOR_WAIT && !erase_owned[redecode_slot]) begin
          sector_busy[redecode_slot] <= 1'b0;
        end
      end

      // Close a re-decode run when its job ends
      if (done_redecode) begin
        sector_busy[done_slot]  <= 1'b0;
        sector_state[done_slot] <= SECTOR_FINAL;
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
      if (free_valid && out_busy[free_slot]) out_busy[free_slot] <= 1'b0;

      // Free the output slot of a result dropped by a release
      if (redecode_drop) out_busy[redecode_drop_slot] <= 1'b0;
    end
  end

endmodule
