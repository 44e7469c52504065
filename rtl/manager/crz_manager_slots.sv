// Sector slot table

module crz_manager_slots
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    crz_manager_table_if.slots sector_table,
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
    input logic [ITER_W-1:0] done_iters,
    input logic [15:0] done_corrected,
    input logic redecode_abandon,
    input logic erase_done,
    input logic [1:0] erase_slot,
    input logic erase_ap,
    input logic redecode_drop,
    input logic redecode_drop_slot,
    output logic [SLOTS-1:0][1:0] sector_sample,
    output logic [SLOTS-1:0][DESC_W-1:0] sector_desc,
    output logic [SLOTS-1:0][13:0] sector_erased,
    output logic [SLOTS-1:0] sector_ap,
    output crz_erase_range_t [SLOTS-1:0][ERASE_RANGES-1:0] sector_ranges,
    output logic [SLOTS-1:0][4:0] sector_range_count,
    output logic [1:0] replay_sample,
    output logic [1:0] capture_count
);

  localparam int unsigned DEADLINE_CLOCKS = (LANES == 8) ? 14600 : 29200;
  localparam int unsigned STOP_AFTER = DEADLINE_CLOCKS - STOP_MARGIN;

  logic [ORDER_W-1:0] order_next;
  logic [SAMPLE_SLOTS-1:0] sample_busy;
  logic free_sample_any;
  logic [1:0] free_sample;
  logic port_hold;

  // Stop times and their next values
  logic [TIME_W-1:0] now;
  logic [SLOTS-1:0][TIME_W-1:0] sector_stop;
  logic [SLOTS-1:0] stop_hold;
  logic [SLOTS-1:0][TIME_W-1:0] stop_next;
  logic [SLOTS-1:0][TIME_W-1:0] left_next;

  // Grants waiting for their record
  logic [SLOTS-1:0][1:0] capture_slot;

  // Pick the lowest free slots
  always_comb begin
    sector_table.free_llr_any = 1'b0;
    sector_table.free_llr = '0;
    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      if (!sector_table.sector_busy[s]) begin
        sector_table.free_llr_any = 1'b1;
        sector_table.free_llr = 2'(s);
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

  assign sector_table.grant = fmt.alloc_req && sector_table.free_llr_any && free_sample_any;

  // Both output slots wait for the read port and no sector in flight holds one
  assign port_hold = (sector_table.out_busy == '1) &&
      ((sector_table.sector_busy & sector_table.sector_has_out) == '0);

  // Hold the stop time of a waiting sector while the read port holds both output slots
  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      stop_hold[s] = port_hold && sector_table.sector_busy[s] && sector_table.sector_full[s] &&
          sector_table.sector_recorded[s] && !sector_table.sector_discard[s] &&
          !sector_table.sector_expired[s] && !sector_table.is_redecode[s] &&
          sector_table.sector_state[s] == SECTOR_WAIT && !sector_table.sector_has_out[s];
    end
  end

  // Form next stop times and the clocks left before them
  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      stop_next[s] = sector_stop[s];
      left_next[s] = sector_table.sector_left[s] - TIME_W'(1);
      if (sector_table.grant && sector_table.free_llr == 2'(s)) begin
        stop_next[s] = now + TIME_W'(STOP_AFTER);
        left_next[s] = TIME_W'(STOP_AFTER - 1);
      end
      if (stop_hold[s]) begin
        stop_next[s] = sector_stop[s] + TIME_W'(1);
        left_next[s] = sector_table.sector_left[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      now <= '0;
      order_next <= '0;
      sector_table.sector_busy <= '0;
      sector_table.sector_state <= {SLOTS{SECTOR_WAIT}};
      sector_sample <= '0;
      sector_stop <= '0;
      sector_table.sector_left <= '0;
      sector_table.stop_before <= '0;
      sector_table.sector_expired <= '0;
      sector_table.sector_full <= '0;
      sector_table.sector_recorded <= '0;
      sector_table.sector_discard <= '0;
      sector_table.sector_order <= '0;
      sector_table.sector_has_out <= '0;
      sector_table.sector_out <= '0;
      sector_desc <= '0;
      sector_erased <= '0;
      sector_table.sector_ctx <= '0;
      sector_table.sector_need <= {SLOTS{first_need(RETRY_NORMAL, '0, '0, LANES)}};
      sector_table.sector_second <= '0;
      sector_table.sector_has_ap <= '0;
      sector_ap <= '0;
      sector_table.sector_iters <= '0;
      sector_table.sector_corrected <= '0;
      sector_table.ap_busy <= '0;
      replay_sample <= '0;
      sample_busy <= '0;
      sector_table.out_busy <= '0;
      capture_slot <= '0;
      capture_count <= '0;
      fmt.alloc_ack <= 1'b0;
      fmt.alloc_ok <= 1'b0;
      fmt.alloc_llr_slot <= '0;
      sector_ranges <= '0;
      sector_range_count <= '0;
      sector_table.sector_clean <= '0;
      sector_table.sector_ap_clean <= '0;
    end else begin
      now <= now + TIME_W'(1);
      sector_stop <= stop_next;
      sector_table.sector_left <= left_next;
      fmt.alloc_ack <= fmt.alloc_req;

      // Compare next stop times a clock ahead of the sector_table.pick
      for (int i = 0; i < int'(SLOTS); i++) begin
        for (int j = 0; j < int'(SLOTS); j++) begin
          sector_table.stop_before[i][j] <= $signed(stop_next[i] - stop_next[j]) < 0;
        end
      end

      fmt.alloc_ok <= 1'b0;

      // Grant a sample slot and an LLR slot
      if (sector_table.grant) begin
        fmt.alloc_ok <= 1'b1;
        fmt.alloc_llr_slot <= sector_table.free_llr;
        sector_table.sector_busy[sector_table.free_llr] <= 1'b1;
        sector_table.sector_state[sector_table.free_llr] <= SECTOR_WAIT;
        sector_sample[sector_table.free_llr] <= free_sample;
        sector_table.sector_expired[sector_table.free_llr] <= 1'b0;
        sector_table.sector_full[sector_table.free_llr] <= 1'b0;
        sector_table.sector_recorded[sector_table.free_llr] <= 1'b0;
        sector_table.sector_discard[sector_table.free_llr] <= 1'b0;
        sector_table.sector_order[sector_table.free_llr] <= order_next;
        sector_table.sector_has_out[sector_table.free_llr] <= 1'b0;
        sector_table.sector_second[sector_table.free_llr] <= 1'b0;
        sector_table.sector_has_ap[sector_table.free_llr] <= 1'b0;
        sector_table.sector_iters[sector_table.free_llr] <= '0;
        sector_table.sector_corrected[sector_table.free_llr] <= '0;
        sector_table.sector_clean[sector_table.free_llr] <= 1'b0;
        sample_busy[free_sample] <= 1'b1;
        order_next <= order_next + ORDER_W'(1);
        capture_slot[capture_count] <= sector_table.free_llr;
      end

      // Keep the context of each frame
      if (frame.valid && frame.first) begin
        sector_table.sector_ctx[frame.llr_slot] <= frame.ctx;
        sector_table.sector_need[frame.llr_slot] <= first_need(
            frame.ctx.retry, frame.ctx.dec.cap_first, frame.ctx.dec.cap_first_ext, LANES
        );
      end

      // Mark stop times that have passed
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (sector_table.sector_busy[s] && !sector_table.is_redecode[s] && $signed(
                now - sector_stop[s]
            ) >= 0) begin
          sector_table.sector_expired[s] <= 1'b1;
        end
      end

      // Note full LLR slots
      for (int w = 0; w < 2; w++) begin
        if (fill_done[w] && sector_table.sector_busy[fill_slot[w]]) begin
          sector_table.sector_full[fill_slot[w]] <= 1'b1;
          if (sector_table.sector_discard[fill_slot[w]])
            sector_table.sector_busy[fill_slot[w]] <= 1'b0;
        end
      end

      // Pair captured records with their grants, and discard a sector whose record was dropped
      if (fmt.rec_valid && fmt.rec_captured && capture_count != '0) begin
        if (fmt.rec_has_data && !rec_dropped) begin
          sector_table.sector_recorded[capture_slot[0]] <= 1'b1;
          sector_desc[capture_slot[0]] <= desc_push_index;
          sector_erased[capture_slot[0]] <= fmt.rec_erased_bits;
          sector_ranges[capture_slot[0]] <= fmt.rec_ranges;
          sector_range_count[capture_slot[0]] <= fmt.rec_range_count;
          sector_table.sector_clean[capture_slot[0]] <= fmt.rec_range_count == '0;
        end else begin
          sector_table.sector_discard[capture_slot[0]] <= 1'b1;
          sample_busy[sector_sample[capture_slot[0]]]  <= 1'b0;

          // Free the slot also when its last LLR is stored in this clock, or it is never freed
          if (sector_table.sector_full[capture_slot[0]] ||
              (fill_done[0] && fill_slot[0] == capture_slot[0]))
            sector_table.sector_busy[capture_slot[0]] <= 1'b0;
        end
      end
      begin
        logic pop;
        logic add;
        pop = fmt.rec_valid && fmt.rec_captured && capture_count != '0;
        add = sector_table.grant;
        if (pop) begin
          for (int s = 0; s + 1 < int'(SLOTS); s++) capture_slot[s] <= capture_slot[s+1];
          if (add) capture_slot[capture_count-2'd1] <= sector_table.free_llr;
        end
        capture_count <= capture_count + 2'(add) - 2'(pop);
      end

      // Reserve the output and a-priori slots of an offered job
      if (sector_table.offer) begin
        sector_table.sector_state[sector_table.pick] <= SECTOR_QUEUED;
        if (!sector_table.sector_has_out[sector_table.pick]) begin
          sector_table.sector_has_out[sector_table.pick] <= 1'b1;
          sector_table.sector_out[sector_table.pick] <= sector_table.out_free;
          sector_table.out_busy[sector_table.out_free] <= 1'b1;
        end
        if (sector_table.first_ext) begin
          sector_table.sector_ap_clean[sector_table.pick] <= sector_range_count[sector_table.pick] == '0;
          sector_table.sector_has_ap[sector_table.pick] <= 1'b1;
          sector_ap[sector_table.pick] <= sector_table.ap_free;
          sector_table.ap_busy[sector_table.ap_free] <= 1'b1;
        end
      end
      if (sector_table.taken) sector_table.sector_state[sector_table.offer_slot] <= SECTOR_RUNNING;

      // Queue a replay after a failed first pass
      if (sector_table.done_final) begin
        sector_table.sector_iters[sector_table.done_slot] <= done_iters;
        sector_table.sector_corrected[sector_table.done_slot] <= done_corrected;
        if (sector_table.done_replay)
          sector_table.sector_state[sector_table.done_slot] <= SECTOR_REPLAY_WAIT;
      end

      // Start the replay into the same LLR slot
      if (sector_table.replay_start) begin
        sector_table.sector_state[sector_table.replay_pick] <= SECTOR_REPLAY;
        sector_table.sector_full[sector_table.replay_pick] <= 1'b0;
        sector_table.sector_clean[sector_table.replay_pick] <= sector_range_count[sector_table.replay_pick] == '0;
        sector_table.sector_second[sector_table.replay_pick] <= 1'b1;
        replay_sample <= sector_sample[sector_table.replay_pick];
      end
      if (fill_done[1] && sector_table.sector_busy[fill_slot[1]] &&
          !sector_table.sector_discard[fill_slot[1]] &&
          sector_table.sector_state[fill_slot[1]] == SECTOR_REPLAY) begin
        if (sector_table.is_redecode[fill_slot[1]]) begin
          sector_table.sector_state[fill_slot[1]] <= SECTOR_WAIT;
        end else begin
          sector_table.sector_state[fill_slot[1]]  <= SECTOR_SECOND_WAIT;
          sector_table.sector_has_ap[fill_slot[1]] <= 1'b0;
          if (sector_table.sector_has_ap[fill_slot[1]])
            sector_table.ap_busy[sector_ap[fill_slot[1]]] <= 1'b0;
        end
      end

      // Load the retained sector for a re-decode run
      if (sector_table.redecode_start) begin
        sector_table.sector_busy[sector_table.free_llr] <= 1'b1;
        sector_table.sector_state[sector_table.free_llr] <= SECTOR_REPLAY;
        sector_sample[sector_table.free_llr] <= retained_sample;
        sector_table.sector_expired[sector_table.free_llr] <= 1'b0;
        sector_table.sector_full[sector_table.free_llr] <= 1'b0;
        sector_table.sector_recorded[sector_table.free_llr] <= 1'b1;
        sector_table.sector_discard[sector_table.free_llr] <= 1'b0;
        sector_table.sector_has_out[sector_table.free_llr] <= 1'b0;
        sector_table.sector_second[sector_table.free_llr] <= 1'b0;
        sector_table.sector_has_ap[sector_table.free_llr] <= 1'b0;
        sector_table.sector_iters[sector_table.free_llr] <= '0;
        sector_table.sector_corrected[sector_table.free_llr] <= '0;
        sector_erased[sector_table.free_llr] <= retained_erased;
        sector_ranges[sector_table.free_llr] <= retained_ranges;
        sector_range_count[sector_table.free_llr] <= retained_range_count;
        sector_table.sector_clean[sector_table.free_llr] <= retained_range_count == '0;
        sector_table.sector_ctx[sector_table.free_llr] <= redecode_ctx;
        sector_table.sector_need[sector_table.free_llr] <= first_need(
            redecode_ctx.retry, redecode_ctx.dec.cap_first, redecode_ctx.dec.cap_first_ext, LANES
        );
        replay_sample <= retained_sample;
      end

      // Release the slot of a cancelled re-decode run
      if (sector_table.redecode_stop) begin
        if (sector_table.sector_state[sector_table.redecode_slot] == SECTOR_REPLAY)
          sector_table.sector_discard[sector_table.redecode_slot] <= 1'b1;
        if (sector_table.sector_state[sector_table.redecode_slot] == SECTOR_WAIT &&
            !sector_table.erase_owned[sector_table.redecode_slot]) begin
          sector_table.sector_busy[sector_table.redecode_slot] <= 1'b0;
        end
      end

      // Close a re-decode run when its job ends
      if (sector_table.done_redecode) begin
        sector_table.sector_busy[sector_table.done_slot]  <= 1'b0;
        sector_table.sector_state[sector_table.done_slot] <= SECTOR_FINAL;
        if (sector_table.redecode_cancel || redecode_abandon)
          sector_table.out_busy[sector_table.sector_out[sector_table.done_slot]] <= 1'b0;
      end

      // Close a sector and free its slots
      if (sector_table.finish) begin
        sector_table.sector_state[sector_table.finish_slot] <= SECTOR_FINAL;
        sector_table.sector_busy[sector_table.finish_slot]  <= 1'b0;
        if (sector_table.sector_has_ap[sector_table.finish_slot])
          sector_table.ap_busy[sector_ap[sector_table.finish_slot]] <= 1'b0;
        sector_table.sector_has_ap[sector_table.finish_slot] <= 1'b0;
        sample_busy[sector_sample[sector_table.finish_slot]] <= 1'b0;
      end

      // Note a finished erase pass
      if (erase_done) begin
        if (erase_ap) sector_table.sector_ap_clean[erase_slot] <= 1'b1;
        else sector_table.sector_clean[erase_slot] <= 1'b1;
        if (sector_table.is_redecode[erase_slot] && sector_table.redecode_cancel && !erase_ap) begin
          sector_table.sector_busy[erase_slot] <= 1'b0;
        end
      end

      // Return output slots
      if (free_valid && sector_table.out_busy[free_slot]) sector_table.out_busy[free_slot] <= 1'b0;

      // Free the output slot of a result dropped by a release
      if (redecode_drop) sector_table.out_busy[redecode_drop_slot] <= 1'b0;
    end
  end

endmodule
