// Slot table ownership proof

module crz_mgr_slots_formal (
    input logic                          clk,
    input logic                          chan_rst,
    input logic                          alloc_req,
    input logic                          frame_first,
    input logic                    [1:0] frame_slot,
    input crz_pkg::crz_retry_e           frame_retry,
    input crz_pkg::crz_dec_param_t       frame_dec,
    input logic                          live_last,
    input logic                    [1:0] live_slot,
    input logic                          rec_valid,
    input logic                          rec_captured,
    input logic                          rec_has_data,
    input logic                    [4:0] rec_range_count,
    input logic                          rec_drop,
    input logic                    [3:0] push_index,
    input logic                          push_taken,
    input logic                          reader_busy,
    input logic                          replay_last,
    input logic                          erase_end,
    input logic                          dec_done,
    input logic                    [1:0] dec_done_slot,
    input logic                          dec_syndrome_ok,
    input logic                          out_free,
    input logic                          out_free_slot,
    input logic                          redecode_allowed,
    input logic                          release_cmd,
    input logic                          redecode_cmd,
    input logic                          redecode_match,
    input crz_pkg::crz_retry_e           redecode_retry,
    input crz_pkg::crz_dec_param_t       bank_dec
);
  import crz_pkg::*;
  import crz_manager_pkg::*;

  localparam int unsigned LANES = 8;
  localparam int unsigned ERASE_MAX = 2;
  localparam int unsigned DONE_MAX = 3;
  localparam int unsigned LATE_BOUND = ERASE_MAX + DONE_MAX + 4;

  logic rst_n = 1'b0;

  crz_manager_table_if sector_table ();
  crz_fmt_mgr_if fmt (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame (.clk(clk));
  crz_dec_job_if job (.clk(clk));
  crz_cfg_if cfg (.clk(clk));
  crz_retain_if retain (.clk(clk));

  // Slot table outputs
  logic [LLR_SLOTS-1:0][1:0] sector_sample;
  logic [LLR_SLOTS-1:0][DESC_W-1:0] sector_desc;
  logic [LLR_SLOTS-1:0][13:0] sector_erased;
  logic [LLR_SLOTS-1:0] sector_ap;
  crz_erase_range_t [LLR_SLOTS-1:0][ERASE_RANGES-1:0] sector_ranges;
  logic [LLR_SLOTS-1:0][4:0] sector_range_count;
  logic [1:0] replay_sample;
  logic [1:0] capture_count;

  // Scheduler outputs
  logic replay_start_q;
  logic [1:0] replay_slot_q;
  logic replay_zero_q;
  logic replay_cut;
  logic redecode_running;
  logic redecode_result;
  logic finish_ok;
  logic [ITER_W-1:0] finish_iters;
  logic [15:0] finish_corrected;
  logic finish_data;
  logic finish_second;
  logic finish_retain;
  logic erase_start;
  logic [1:0] erase_pick;
  logic erase_pick_ap;

  // Retained slot
  logic retained_valid;
  logic [1:0] retained_sample;
  logic [13:0] retained_erased;
  logic [4:0] retained_range_count;
  crz_erase_range_t [ERASE_RANGES-1:0] retained_ranges;
  logic redecode_accepted;
  logic redecode_abandon;
  logic retain_release;
  logic redecode_push;
  crz_desc_t redecode_desc;
  logic redecode_drop;
  logic redecode_drop_slot;
  crz_ctx_t redecode_ctx;
  crz_desc_t redecode_fill;

  // Erase engine model
  logic erase_busy;
  logic [1:0] erase_slot;
  logic erase_ap;
  logic erase_done;
  logic [2:0] erase_age;

  // Decoder model
  logic [LLR_SLOTS-1:0] dec_held;
  logic [LLR_SLOTS-1:0][2:0] stop_age;
  logic [1:0] dec_count;

  // Environment state
  logic [LLR_SLOTS-1:0] frame_wait;
  logic [LLR_SLOTS-1:0] live_wait;
  logic replay_active;
  logic [1:0] replay_slot;
  logic [OUTPUT_SLOTS-1:0] out_final;

  // Ghost state
  logic [LLR_SLOTS-1:0] closed;
  logic [LLR_SLOTS-1:0][2:0] capture_tag;
  logic [2:0] grant_count;
  logic [2:0] pair_count;
  logic [LLR_SLOTS-1:0][3:0] late;
  logic [LLR_SLOTS-1:0] live;
  logic [LLR_SLOTS-1:0] live_q;
  logic [LLR_SLOTS-1:0] sample_holder;
  logic pair;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Drive the format unit side
  always_comb begin
    fmt.alloc_req = alloc_req;
    fmt.rec_valid = rec_valid;
    fmt.rec_seq = '0;
    fmt.rec_zone = '0;
    fmt.rec_result = RESULT_GOOD;
    fmt.rec_captured = rec_captured;
    fmt.rec_has_data = rec_has_data;
    fmt.rec_erased_bits = '0;
    fmt.rec_range_count = rec_range_count;
    fmt.rec_ranges = '0;
    frame.valid = frame_first;
    frame.first = frame_first;
    frame.last = 1'b0;
    frame.ready = 1'b1;
    frame.y = '0;
    frame.erase = '0;
    frame.apriori = '0;
    frame.llr_slot = frame_slot;
    frame.ctx = '0;
    frame.ctx.retry = frame_retry;
    frame.ctx.dec = frame_dec;
  end

  // Drive the register block side
  always_comb begin
    cfg.chan_rst = chan_rst;
    cfg.glb = '0;
    cfg.glb.redecode_allowed = redecode_allowed;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    cfg.bank[0].dec = bank_dec;
    retain.release_cmd = release_cmd;
    retain.redecode_cmd = redecode_cmd;
    retain.redecode_seq = redecode_match ? retain.retained_seq : ~retain.retained_seq;
    retain.redecode_bank = 1'b0;
    retain.redecode_zone = '0;
    retain.redecode_retry = redecode_retry;
  end

  // Fill the re-decode descriptor with its output slot
  always_comb begin
    redecode_fill = '0;
    redecode_fill.out_slot = sector_table.sector_out[sector_table.done_slot];
  end

  // Drive the decoder side
  always_comb begin
    job.req_ready = rst_n && !chan_rst && dec_count < 2'd2;
    job.done_valid = dec_done;
    job.done = '0;
    job.done.llr_slot = dec_done_slot;
    job.done.syndrome_ok = dec_syndrome_ok;
  end

  crz_manager_slots #(
      .LANES(LANES)
  ) u_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chan_rst            (chan_rst),
      .sector_table        (sector_table),
      .fmt                 (fmt),
      .frame               (frame),
      .free_valid          (out_free),
      .free_slot           (out_free_slot),
      .fill_done           ({replay_last, live_last}),
      .fill_slot           ({replay_slot, live_slot}),
      .desc_push_index     (push_index),
      .rec_dropped         (rec_drop),
      .retained_valid      (retained_valid),
      .retained_sample     (retained_sample),
      .retained_erased     (retained_erased),
      .retained_range_count(retained_range_count),
      .retained_ranges     (retained_ranges),
      .redecode_ctx        (redecode_ctx),
      .done_iters          (job.done.iters),
      .done_corrected      (job.done.corrected_bits),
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
      .replay_reader_busy(reader_busy),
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

  crz_manager_retain u_retain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chan_rst            (chan_rst),
      .cfg                 (cfg),
      .retain              (retain),
      .keep                (sector_table.finish && finish_retain),
      .keep_sample         (sector_sample[sector_table.finish_slot]),
      .keep_seq            (sector_table.sector_ctx[sector_table.finish_slot].seq),
      .keep_erased         (sector_erased[sector_table.finish_slot]),
      .keep_range_count    (sector_range_count[sector_table.finish_slot]),
      .keep_ranges         (sector_ranges[sector_table.finish_slot]),
      .running             (redecode_running),
      .result              (redecode_result),
      .result_desc         (redecode_fill),
      .push_taken          (push_taken),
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

  // Model the erase engine: one pass at a time, done in the clock after busy falls
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      erase_busy <= 1'b0;
      erase_slot <= '0;
      erase_ap   <= 1'b0;
      erase_done <= 1'b0;
      erase_age  <= '0;
    end else begin
      erase_done <= 1'b0;
      if (!erase_busy && erase_start) begin
        erase_busy <= 1'b1;
        erase_slot <= erase_pick;
        erase_ap   <= erase_pick_ap;
        erase_age  <= '0;
      end else if (erase_busy) begin
        erase_age <= erase_age + 3'd1;
        if (erase_end) begin
          erase_busy <= 1'b0;
          erase_done <= 1'b1;
        end
      end
    end
  end

  // Model the decoder: up to two jobs, each ended once, a stopped job within DONE_MAX clocks
  always_comb begin
    dec_count = 2'(dec_held[0]) + 2'(dec_held[1]) + 2'(dec_held[2]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      dec_held <= '0;
      stop_age <= '0;
    end else begin
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        if (dec_held[s] && job.stop_slots[s]) stop_age[s] <= stop_age[s] + 3'd1;
      end
      if (dec_done) begin
        dec_held[dec_done_slot] <= 1'b0;
        stop_age[dec_done_slot] <= '0;
      end
      if (job.req_valid && job.req_ready) begin
        dec_held[job.req.llr_slot] <= 1'b1;
        stop_age[job.req.llr_slot] <= '0;
      end
    end
  end

  // Track frames, live LLRs, the replay pass and output slots owned by the read output
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      frame_wait <= '0;
      live_wait <= '0;
      replay_active <= 1'b0;
      replay_slot <= '0;
      out_final <= '0;
    end else begin
      if (frame_first) frame_wait[frame_slot] <= 1'b0;
      if (live_last) live_wait[live_slot] <= 1'b0;
      if (sector_table.grant) begin
        frame_wait[sector_table.free_llr] <= 1'b1;
        live_wait[sector_table.free_llr]  <= 1'b1;
      end
      if (replay_last) replay_active <= 1'b0;
      if (replay_start_q) begin
        replay_active <= 1'b1;
        replay_slot   <= replay_slot_q;
      end
      for (int o = 0; o < int'(OUTPUT_SLOTS); o++) begin
        if (!sector_table.out_busy[o]) out_final[o] <= 1'b0;
      end
      if (sector_table.finish && sector_table.sector_has_out[sector_table.finish_slot])
        out_final[sector_table.sector_out[sector_table.finish_slot]] <= 1'b1;
      if (push_taken) out_final[redecode_desc.out_slot] <= 1'b1;
    end
  end

  // Constrain the inputs to legal traffic
  always_comb begin
    if (rst_n && !chan_rst) begin
      assume (frame_slot < 2'(LLR_SLOTS));
      assume (live_slot < 2'(LLR_SLOTS));
      assume (dec_done_slot < 2'(LLR_SLOTS));
      assume (!frame_first || frame_wait[frame_slot]);
      assume (!live_last || (live_wait[live_slot] && !frame_wait[live_slot]));
      assume (!rec_valid || !rec_captured || capture_count != '0);
      assume (!rec_drop || (rec_valid && rec_captured && rec_has_data));
      assume (!push_taken || (redecode_push && !rec_valid));
      assume (!reader_busy || replay_active);
      assume (!replay_last || (replay_active && !reader_busy && !replay_start_q));
      assume (!erase_end || erase_busy);
      assume (!dec_done || dec_held[dec_done_slot]);
      assume (!out_free || !sector_table.out_busy[out_free_slot] || out_final[out_free_slot]);
    end
  end

  // Bound the decoder and the erase engine, and end the live pass and a replay before the stop
  // time as in the worst-case schedule
  always_comb begin
    if (rst_n && !chan_rst) begin
      assume (!erase_busy || erase_age < 3'(ERASE_MAX));
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        assume (stop_age[s] < 3'(DONE_MAX));
        assume (!(live[s] && sector_table.sector_expired[s] && (live_wait[s] || frame_wait[s])));
        assume (!(live[s] && sector_table.sector_expired[s] && !sector_table.sector_discard[s] &&
                  !sector_table.sector_recorded[s]));
        assume (!(live[s] && sector_table.sector_expired[s] &&
                  sector_table.sector_state[s] == SECTOR_REPLAY));
      end
    end
  end

  // Ghost owners, capture order and clocks past the stop time
  always_comb begin
    for (int s = 0; s < int'(LLR_SLOTS); s++) begin
      live[s] = sector_table.sector_busy[s] && !sector_table.is_redecode[s];
      sample_holder[s] = live[s] && !sector_table.sector_discard[s];
    end
    pair = rec_valid && rec_captured && capture_count != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      closed <= '0;
      capture_tag <= '0;
      grant_count <= '0;
      pair_count <= '0;
      late <= '0;
      live_q <= '0;
    end else begin
      live_q <= live;
      if (sector_table.finish) closed[sector_table.finish_slot] <= 1'b1;
      if (pair && !(rec_has_data && !rec_drop)) closed[u_slots.capture_slot[0]] <= 1'b1;
      if (pair) pair_count <= pair_count + 3'd1;
      if (sector_table.grant) begin
        closed[sector_table.free_llr] <= 1'b0;
        capture_tag[sector_table.free_llr] <= grant_count;
        grant_count <= grant_count + 3'd1;
      end
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        if (live[s] && sector_table.sector_expired[s]) begin
          if (late[s] != '1) late[s] <= late[s] + 4'd1;
        end else begin
          late[s] <= '0;
        end
      end
    end
  end

  // Keep one owner per slot of every kind
  always_ff @(posedge clk) begin
    if (rst_n && !chan_rst) begin
      if (sector_table.grant) begin
        assert (!sector_table.sector_busy[sector_table.free_llr]);
        assert (!u_slots.sample_busy[u_slots.free_sample]);
        assert (!(retained_valid && retained_sample == u_slots.free_sample));
      end
      if (sector_table.redecode_start) assert (!sector_table.sector_busy[sector_table.free_llr]);
      if (erase_busy) assert (sector_table.sector_busy[erase_slot]);
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        if (dec_held[s]) assert (sector_table.sector_busy[s]);
        if (sample_holder[s]) begin
          assert (u_slots.sample_busy[sector_sample[s]]);
          assert (!(retained_valid && retained_sample == sector_sample[s]));
        end
        if (live[s] && sector_table.sector_has_out[s]) begin
          assert (sector_table.out_busy[sector_table.sector_out[s]]);
          assert (!out_final[sector_table.sector_out[s]]);
        end
        if (sector_table.sector_busy[s] && sector_table.sector_has_ap[s])
          assert (sector_table.ap_busy[sector_ap[s]]);
        for (int t = 0; t < int'(LLR_SLOTS); t++) begin
          if (s != t) begin
            if (sample_holder[s] && sample_holder[t]) assert (sector_sample[s] != sector_sample[t]);
            if (sector_table.sector_busy[s] && sector_table.sector_has_out[s] &&
                sector_table.sector_busy[t] && sector_table.sector_has_out[t])
              assert (sector_table.sector_out[s] != sector_table.sector_out[t]);
            if (sector_table.sector_busy[s] && sector_table.sector_has_ap[s] &&
                sector_table.sector_busy[t] && sector_table.sector_has_ap[t])
              assert (sector_ap[s] != sector_ap[t]);
          end
        end
      end
    end
  end

  // Close every captured sector once, and free its slot only after that
  always_ff @(posedge clk) begin
    if (rst_n && !chan_rst) begin
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        if (sector_table.finish && sector_table.finish_slot == 2'(s)) begin
          assert (live[s]);
          assert (!closed[s]);
        end
        if (live_q[s] && !sector_table.sector_busy[s]) assert (closed[s]);
        assert (!(live[s] && sector_table.sector_discard[s] && sector_table.sector_full[s]));
      end
    end
  end

  // Pair records with grants in capture order
  always_ff @(posedge clk) begin
    if (rst_n && !chan_rst) begin
      if (pair) assert (capture_tag[u_slots.capture_slot[0]] == pair_count);
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        for (int t = 0; t < int'(LLR_SLOTS); t++) begin
          if (s != t && live[s] && live[t])
            assert ((capture_tag[s] - capture_tag[t]) == 3'(sector_table.sector_order[s] -
                                                            sector_table.sector_order[t]));
        end
      end
    end
  end

  // Free the slot within LATE_BOUND clocks of the stop time
  always_ff @(posedge clk) begin
    if (rst_n && !chan_rst) begin
      for (int s = 0; s < int'(LLR_SLOTS); s++) assert (late[s] <= 4'(LATE_BOUND));
    end
  end

  // Reach the cases that the properties are about
  always_ff @(posedge clk) begin
    if (rst_n && !chan_rst) begin
      cover (sector_table.grant && sector_table.sector_busy == 3'b011 && retained_valid);
      cover (sector_table.replay_start && dec_count != 2'd0);
      cover (alloc_req && !sector_table.grant && sector_table.sector_busy == '1);
      cover (redecode_running && sector_table.redecode_stop &&
             sector_table.sector_state[sector_table.redecode_slot] == SECTOR_RUNNING);
      cover (sector_table.finish && late[sector_table.finish_slot] != '0);
      cover (pair && !rec_has_data && live_last && live_slot == u_slots.capture_slot[0]);
      cover (sector_table.finish && sector_table.finish_slot == 2'd2 &&
             sector_table.sector_second[2]);
    end
  end

endmodule
