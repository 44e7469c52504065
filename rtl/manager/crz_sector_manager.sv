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

  typedef enum logic [1:0] {
    SECTOR_WAIT,
    SECTOR_QUEUED,
    SECTOR_RUNNING,
    SECTOR_FINAL
  } sector_state_e;

  logic                                                     chan_rst;
  logic          [      TIME_W-1:0]                         now;
  logic          [     ORDER_W-1:0]                         order_next;

  // Sector table, indexed by LLR slot
  logic          [   LLR_SLOTS-1:0]                         sector_busy;
  sector_state_e [   LLR_SLOTS-1:0]                         sector_state;
  logic          [   LLR_SLOTS-1:0][        1:0]            sector_sample;
  logic          [   LLR_SLOTS-1:0][ TIME_W-1:0]            sector_stop;
  logic          [   LLR_SLOTS-1:0]                         sector_expired;
  logic          [   LLR_SLOTS-1:0]                         sector_full;
  logic          [   LLR_SLOTS-1:0]                         sector_recorded;
  logic          [   LLR_SLOTS-1:0]                         sector_discard;
  logic          [   LLR_SLOTS-1:0][ORDER_W-1:0]            sector_order;
  logic          [   LLR_SLOTS-1:0]                         sector_has_out;
  logic          [   LLR_SLOTS-1:0]                         sector_out;
  logic          [   LLR_SLOTS-1:0][ DESC_W-1:0]            sector_desc;
  logic          [   LLR_SLOTS-1:0][       13:0]            sector_erased;
  crz_ctx_t      [   LLR_SLOTS-1:0]                         sector_ctx;

  logic          [SAMPLE_SLOTS-1:0]                         sample_busy;
  logic          [OUTPUT_SLOTS-1:0]                         out_busy;

  // Grants waiting for their record
  logic          [   LLR_SLOTS-1:0][        1:0]            capture_slot;
  logic          [             1:0]                         capture_count;

  // Allocation
  logic                                                     free_llr_any;
  logic          [             1:0]                         free_llr;
  logic                                                     free_sample_any;
  logic          [             1:0]                         free_sample;

  // Scheduling
  logic          [   LLR_SLOTS-1:0]                         ready;
  logic          [   LLR_SLOTS-1:0]                         pending;
  logic                                                     oldest_any;
  logic          [             1:0]                         oldest;
  logic                                                     pick_any;
  logic          [             1:0]                         pick;
  logic                                                     out_free_any;
  logic                                                     out_free;
  logic                                                     out_allowed;
  logic                                                     job_active;
  logic          [             1:0]                         job_slot;
  logic                                                     job_accepted;

  // Retained slot
  logic                                                     retained_valid;
  logic          [             1:0]                         retained_sample;
  logic          [       SEQ_W-1:0]                         retained_seq;

  // Buffer traffic
  logic          [             1:0]                         info_we;
  logic          [             1:0][        1:0]            info_slot;
  logic          [             1:0][        7:0]            info_col;
  logic          [             1:0][ LDPC_Z-1:0][LLR_W-1:0] info_data;
  logic          [             1:0]                         parity_we;
  logic          [             1:0][        1:0]            parity_slot;
  logic          [             1:0][        3:0]            parity_col;
  logic          [             1:0][ LDPC_Z-1:0][LLR_W-1:0] parity_data;
  logic          [             1:0]                         fill_done;
  logic          [             1:0][        1:0]            fill_slot;
  logic                                                     llr_collision;

  // Descriptor queue
  logic                                                     desc_push;
  logic                                                     desc_push_complete;
  crz_desc_t                                                desc_push_value;
  logic          [      DESC_W-1:0]                         desc_push_index;
  logic                                                     desc_full;
  logic                                                     desc_fill;
  logic          [      DESC_W-1:0]                         desc_fill_index;
  crz_desc_t                                                desc_fill_value;

  // Final result of a decode
  logic                                                     done_final;
  logic          [             1:0]                         done_slot;
  logic                                                     done_retain;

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
      pending[s] = sector_busy[s] && sector_state[s] != SECTOR_FINAL && !sector_discard[s];
      if (pending[s] && (!oldest_any || $signed(sector_order[s] - sector_order[oldest]) < 0)) begin
        oldest_any = 1'b1;
        oldest = 2'(s);
      end
    end
  end

  // Choose the ready job with the earliest deadline
  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      ready[s] = sector_busy[s] && sector_full[s] && sector_recorded[s] && !sector_discard[s] &&
          sector_state[s] == SECTOR_WAIT;
      if (ready[s] && (!pick_any || $signed(sector_stop[s] - sector_stop[pick]) < 0)) begin
        pick_any = 1'b1;
        pick = 2'(s);
      end
    end
    out_free_any = out_busy != '1;
    out_free = out_busy[0];
    out_allowed = out_free_any && ((oldest_any && oldest == pick) ||
        (oldest_any && sector_has_out[oldest]) || (out_busy == '0));
  end

  assign done_final  = job.done_valid && job_active;
  assign done_slot   = job_slot;
  assign done_retain = !job.done.syndrome_ok && !retained_valid;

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
      sample_busy <= '0;
      out_busy <= '0;
      capture_slot <= '0;
      capture_count <= '0;
      fmt.alloc_ack <= 1'b0;
      fmt.alloc_ok <= 1'b0;
      fmt.alloc_llr_slot <= '0;
      job.req_valid <= 1'b0;
      job.req <= '0;
      job_active <= 1'b0;
      job_slot <= '0;
      job_accepted <= 1'b0;
      retained_valid <= 1'b0;
      retained_sample <= '0;
      retained_seq <= '0;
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
        sample_busy[free_sample] <= 1'b1;
        order_next <= order_next + ORDER_W'(1);
        capture_slot[capture_count] <= free_llr;
      end

      // Keep the context of each frame
      if (frame.valid && frame.first) sector_ctx[frame.llr_slot] <= frame.ctx;

      // Mark stop times that have passed
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        if (sector_busy[s] && $signed(now - sector_stop[s]) >= 0) sector_expired[s] <= 1'b1;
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

      // Offer the chosen job with an output slot
      if (!job_active && pick_any && out_allowed) begin
        job_active <= 1'b1;
        job_slot <= pick;
        job_accepted <= 1'b0;
        job.req_valid <= 1'b1;
        job.req.seq <= sector_ctx[pick].seq;
        job.req.llr_slot <= pick;
        job.req.out_slot <= out_free;
        job.req.ap_slot <= 1'b0;
        job.req.second <= 1'b0;
        job.req.write_ext <= 1'b0;
        job.req.cap <= (sector_ctx[pick].retry == RETRY_EXTENDED) ?
            sector_ctx[pick].dec.cap_first_ext : sector_ctx[pick].dec.cap_first;
        sector_state[pick] <= SECTOR_QUEUED;
        sector_has_out[pick] <= 1'b1;
        sector_out[pick] <= out_free;
        out_busy[out_free] <= 1'b1;
      end
      if (job.req_valid && job.req_ready) begin
        job.req_valid <= 1'b0;
        job_accepted <= 1'b1;
        sector_state[job_slot] <= SECTOR_RUNNING;
      end

      // Finish a sector on its last decode
      if (done_final) begin
        job_active <= 1'b0;
        job_accepted <= 1'b0;
        sector_state[done_slot] <= SECTOR_FINAL;
        sector_busy[done_slot] <= 1'b0;
        if (done_retain) begin
          retained_valid <= 1'b1;
          retained_sample <= sector_sample[done_slot];
          retained_seq <= sector_ctx[done_slot].seq;
        end
        sample_busy[sector_sample[done_slot]] <= 1'b0;
      end

      // Return output slots
      if (desc.free_valid && out_busy[desc.free_slot]) out_busy[desc.free_slot] <= 1'b0;

      // Release the retained samples
      if (retain.release_cmd && !(done_final && done_retain)) retained_valid <= 1'b0;
    end
  end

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

    desc_fill = done_final;
    desc_fill_index = sector_desc[done_slot];
    desc_fill_value = '0;
    desc_fill_value.seq = sector_ctx[done_slot].seq;
    desc_fill_value.zone = sector_ctx[done_slot].zone;
    desc_fill_value.has_data = 1'b1;
    desc_fill_value.out_slot = sector_out[done_slot];
    desc_fill_value.result = job.done.syndrome_ok ? RESULT_GOOD : RESULT_UNCORRECTABLE;
    desc_fill_value.syndrome_ok = job.done.syndrome_ok;
    desc_fill_value.global_iters = 2'd1;
    desc_fill_value.local_iters = job.done.iters;
    desc_fill_value.erased_bits = sector_erased[done_slot];
    desc_fill_value.corrected_bits = job.done.corrected_bits;
    desc_fill_value.retained = done_retain;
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

  assign job.stop = job_accepted && sector_expired[job_slot];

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
      .collision        (llr_collision)
  );

  crz_manager_samples #(
      .LANES(LANES)
  ) u_samples (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (chan_rst),
      .frame     (frame),
      .frame_slot(sector_sample[frame.llr_slot])
  );

  // Replay is not started, so its frame stays idle
  assign replay.valid = 1'b0;
  assign replay.first = 1'b0;
  assign replay.last = 1'b0;
  assign replay.y = '0;
  assign replay.erase = '0;
  assign replay.apriori = '0;
  assign replay.llr_slot = '0;
  assign replay.ctx = '0;

  // Report the retained slot
  assign retain.retained = retained_valid;
  assign retain.retained_seq = retained_seq;
  assign retain.busy = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) retain.refused <= 1'b0;
    else retain.refused <= retain.redecode_cmd;
  end

endmodule
