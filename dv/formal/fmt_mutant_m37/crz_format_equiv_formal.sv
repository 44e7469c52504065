// Format unit against its planted fault

// Start a register pair equal and keep it equal
`define CRZ_SAME(path) \
  if (!initialized) assume (u_gold.path == u_mutant.path); \
  assert (u_gold.path == u_mutant.path);

// Start a register pair equal only
`define CRZ_START(path) \
  if (!initialized) assume (u_gold.path == u_mutant.path);

module crz_format_equiv_formal
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              chan_rst,
    input crz_zone_t                         bank              [2],
    input crz_global_t                       glb,
    input logic                              gate_gate,
    input logic                              gate_start,
    input logic                              gate_ignore,
    input crz_result_e                       gate_ignore_result,
    input crz_tag_t                          gate_tag,
    input logic        [SEQ_W-1:0]           gate_seq,
    input logic                              dec_valid,
    input logic        [LANES-1:0]           dec_x,
    input logic        [LANES-1:0][EQ_W-1:0] dec_y,
    input logic        [LANES-1:0]           dec_erase,
    input crz_tag_t                          dec_tag,
    input logic                              dec_restart,
    input logic                              frame_ready,
    input logic                              alloc_ack,
    input logic                              alloc_ok,
    input logic        [      1:0]           alloc_llr_slot
);

  localparam int unsigned FRAME_DELAY = (288 + LANES - 1) / LANES + 12;
  localparam int unsigned DEPTH = FRAME_DELAY - 4;
  // Encoding of the idle sector state inside the unit
  localparam logic [2:0] SECTOR_IDLE = 3'd0;

  logic initialized = 1'b0;
  logic release_valid_gold;
  logic release_bank_gold;
  logic release_valid_mutant;
  logic release_bank_mutant;

  crz_cfg_if cfg (.clk(clk));
  crz_gate_if gate (.clk(clk));
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_if acq_gold (.clk(clk));
  crz_acq_if acq_mutant (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame_gold (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame_mutant (.clk(clk));
  crz_fmt_mgr_if mgr_gold (.clk(clk));
  crz_fmt_mgr_if mgr_mutant (.clk(clk));

  // Drive both copies from the same inputs
  assign cfg.bank[0] = bank[0];
  assign cfg.bank[1] = bank[1];
  assign cfg.glb = glb;
  assign cfg.chan_rst = chan_rst;
  assign gate.gate = gate_gate;
  assign gate.start = gate_start;
  assign gate.ignore = gate_ignore;
  assign gate.ignore_result = gate_ignore_result;
  assign gate.tag = gate_tag;
  assign gate.seq = gate_seq;
  assign dec.valid = dec_valid;
  assign dec.x = dec_x;
  assign dec.y = dec_y;
  assign dec.erase = dec_erase;
  assign dec.tag = dec_tag;
  assign dec.restart = dec_restart;
  assign frame_gold.ready = frame_ready;
  assign frame_mutant.ready = frame_ready;
  assign mgr_gold.alloc_ack = alloc_ack;
  assign mgr_gold.alloc_ok = alloc_ok;
  assign mgr_gold.alloc_llr_slot = alloc_llr_slot;
  assign mgr_mutant.alloc_ack = alloc_ack;
  assign mgr_mutant.alloc_ok = alloc_ok;
  assign mgr_mutant.alloc_llr_slot = alloc_llr_slot;

  crz_format #(
      .LANES(LANES)
  ) u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (gate),
      .dec               (dec),
      .acq               (acq_gold),
      .frame             (frame_gold),
      .mgr               (mgr_gold),
      .release_bank_valid(release_valid_gold),
      .release_bank      (release_bank_gold)
  );

  crz_format_mutant #(
      .LANES(LANES)
  ) u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (gate),
      .dec               (dec),
      .acq               (acq_mutant),
      .frame             (frame_mutant),
      .mgr               (mgr_mutant),
      .release_bank_valid(release_valid_mutant),
      .release_bank      (release_bank_mutant)
  );

  // Mark the first clock, in which both copies hold one arbitrary state
  always_ff @(posedge clk) initialized <= 1'b1;

  // Compare every output
  always_comb begin
    assert (release_valid_gold == release_valid_mutant);
    assert (release_bank_gold == release_bank_mutant);
    assert (acq_gold.preamble == acq_mutant.preamble);
    assert (acq_gold.sync == acq_mutant.sync);
    assert (acq_gold.sector_end == acq_mutant.sector_end);
    assert (frame_gold.valid == frame_mutant.valid);
    assert (frame_gold.first == frame_mutant.first);
    assert (frame_gold.last == frame_mutant.last);
    assert (frame_gold.y == frame_mutant.y);
    assert (frame_gold.erase == frame_mutant.erase);
    assert (frame_gold.apriori == frame_mutant.apriori);
    assert (frame_gold.llr_slot == frame_mutant.llr_slot);
    assert (frame_gold.ctx == frame_mutant.ctx);
    assert (mgr_gold.alloc_req == mgr_mutant.alloc_req);
    assert (mgr_gold.rec_valid == mgr_mutant.rec_valid);
    assert (mgr_gold.rec_seq == mgr_mutant.rec_seq);
    assert (mgr_gold.rec_zone == mgr_mutant.rec_zone);
    assert (mgr_gold.rec_result == mgr_mutant.rec_result);
    assert (mgr_gold.rec_captured == mgr_mutant.rec_captured);
    assert (mgr_gold.rec_has_data == mgr_mutant.rec_has_data);
    assert (mgr_gold.rec_erased_bits == mgr_mutant.rec_erased_bits);
    assert (mgr_gold.rec_range_count == mgr_mutant.rec_range_count);
    assert (mgr_gold.rec_ranges == mgr_mutant.rec_ranges);
  end

  // Start the registered outputs equal
  always_comb begin
    if (!initialized) begin
      assume (acq_gold.sync == acq_mutant.sync);
      assume (acq_gold.sector_end == acq_mutant.sector_end);
      assume (mgr_gold.alloc_req == mgr_mutant.alloc_req);
      assume (mgr_gold.rec_valid == mgr_mutant.rec_valid);
      assume (mgr_gold.rec_seq == mgr_mutant.rec_seq);
      assume (mgr_gold.rec_zone == mgr_mutant.rec_zone);
      assume (mgr_gold.rec_result == mgr_mutant.rec_result);
      assume (mgr_gold.rec_captured == mgr_mutant.rec_captured);
      assume (mgr_gold.rec_has_data == mgr_mutant.rec_has_data);
      assume (mgr_gold.rec_erased_bits == mgr_mutant.rec_erased_bits);
      assume (mgr_gold.rec_range_count == mgr_mutant.rec_range_count);
      assume (mgr_gold.rec_ranges == mgr_mutant.rec_ranges);
      assume (frame_gold.valid == frame_mutant.valid);
      assume (frame_gold.first == frame_mutant.first);
      assume (frame_gold.last == frame_mutant.last);
      assume (frame_gold.y == frame_mutant.y);
      assume (frame_gold.erase == frame_mutant.erase);
      assume (frame_gold.llr_slot == frame_mutant.llr_slot);
      assume (frame_gold.ctx == frame_mutant.ctx);
    end
  end

  // Pair the sector context, windows, framing and records
  always_comb begin
    `CRZ_SAME(dec_prev_valid)
    `CRZ_SAME(x_last)
    `CRZ_SAME(base_count)
    `CRZ_SAME(fmt_param)
    `CRZ_SAME(sector_bank)
    `CRZ_SAME(sector_zone)
    `CRZ_SAME(sector_retry)
    `CRZ_SAME(sector_entry)
    `CRZ_SAME(sector_orphan)
    `CRZ_SAME(release_bank_valid)
    `CRZ_SAME(release_bank)
    `CRZ_SAME(s1_start)
    `CRZ_SAME(s1_base)
    `CRZ_SAME(s1_code)
    `CRZ_SAME(s1_erase)
    `CRZ_SAME(s1_y)
    `CRZ_SAME(s2_start)
    `CRZ_SAME(s2_base)
    `CRZ_SAME(s3_start)
    `CRZ_SAME(s3_base)
    `CRZ_SAME(s4_start)
    `CRZ_SAME(s4_base)
    `CRZ_SAME(s5_base)
    `CRZ_SAME(nominal_valid)
    `CRZ_SAME(nominal_has_a)
    `CRZ_SAME(force_lead)
    `CRZ_SAME(force_lead_back)
    `CRZ_SAME(force_first)
    `CRZ_SAME(mark_a_low)
    `CRZ_SAME(mark_a_high)
    `CRZ_SAME(mark_b_low)
    `CRZ_SAME(mark_b_high)
    `CRZ_SAME(blind_low)
    `CRZ_SAME(range_a)
    `CRZ_SAME(range_b)
    `CRZ_SAME(range_blind)
    `CRZ_SAME(window_a_valid)
    `CRZ_SAME(window_b_valid)
    `CRZ_SAME(high_b)
    `CRZ_SAME(behind_held)
    `CRZ_SAME(behind_first)
    `CRZ_SAME(window_a_start)
    `CRZ_SAME(state)
    `CRZ_SAME(frame_first)
    `CRZ_SAME(frame_end)
    `CRZ_SAME(request_age)
    `CRZ_SAME(captured)
    `CRZ_SAME(fell_pending)
    `CRZ_SAME(fell_count)
    `CRZ_SAME(request_ctx)
    `CRZ_SAME(close_now)
    `CRZ_SAME(close_result)
    `CRZ_SAME(close_captured)
    `CRZ_SAME(push)
    `CRZ_SAME(push_wait)
    `CRZ_SAME(push_count)
    `CRZ_SAME(granted_slot)
    `CRZ_SAME(shorten)
    `CRZ_SAME(shorten_count)
    `CRZ_SAME(entry)
    `CRZ_SAME(entry_wr)
    `CRZ_SAME(entry_rd)
    `CRZ_SAME(entry_used)
    `CRZ_SAME(pending)
    `CRZ_SAME(pending_wr)
    `CRZ_SAME(pending_rd)
    `CRZ_SAME(pending_used)
  end

  // Pair the preamble detector's run and flag state
  always_comb begin
    `CRZ_SAME(u_preamble.prev_code)
    `CRZ_SAME(u_preamble.stage_start)
    `CRZ_SAME(u_preamble.stage_base)
    `CRZ_SAME(u_preamble.stage_code)
    `CRZ_SAME(u_preamble.stage_erased)
    `CRZ_SAME(u_preamble.armed)
    `CRZ_SAME(u_preamble.found)
    `CRZ_SAME(u_preamble.found_pos)
    `CRZ_SAME(u_preamble.found_flagged)
    `CRZ_SAME(u_preamble.found_anchor_code)
    `CRZ_SAME(u_preamble.expired)
    `CRZ_SAME(u_preamble.erased_seen)
    `CRZ_SAME(u_sync.hist_code)
  end

  // Pair the delay line, the frame output and the erasure builder
  always_comb begin
    `CRZ_SAME(u_frame.ring_addr)
    `CRZ_SAME(u_frame.prev_word)
    `CRZ_SAME(u_frame.u_ring.rdata)
    `CRZ_SAME(u_frame.queue)
    `CRZ_SAME(u_frame.running)
    `CRZ_SAME(u_frame.sent)
    `CRZ_SAME(u_frame.out_fbase)
    `CRZ_SAME(u_frame.out_full)
    `CRZ_SAME(u_frame.out_entry)
    `CRZ_SAME(u_erase.prev_erase)
    `CRZ_SAME(u_erase.stage_valid)
    `CRZ_SAME(u_erase.stage_first)
    `CRZ_SAME(u_erase.stage_last)
    `CRZ_SAME(u_erase.stage_full)
    `CRZ_SAME(u_erase.stage_entry)
    `CRZ_SAME(u_erase.stage_erase)
    `CRZ_SAME(u_erase.stage_start)
    `CRZ_SAME(u_erase.stage_pos)
    `CRZ_SAME(u_erase.stage_prefix)
    `CRZ_SAME(u_erase.runs)
    `CRZ_SAME(u_erase.erased_bits)
    `CRZ_SAME(u_erase.ranges)
    `CRZ_SAME(u_erase.done)
    `CRZ_SAME(u_erase.done_full)
    `CRZ_SAME(u_erase.done_entry)
  end

  for (genvar word = 0; word < DEPTH; word++) begin : g_ring
    always_comb begin
      `CRZ_SAME(u_frame.u_ring.g_flop.mem[word])
    end
  end

  // Start the registers that the extra word can reach equal as well
  always_comb begin
    `CRZ_START(s1_valid)
    `CRZ_START(s2_valid)
    `CRZ_START(s3_valid)
    `CRZ_START(s4_valid)
    `CRZ_START(s5_valid)
    `CRZ_START(u_preamble.stage_valid)
    `CRZ_START(u_preamble.prev_erase)
    `CRZ_START(u_preamble.stage_trail)
    `CRZ_START(u_preamble.stage_all)
    `CRZ_START(u_preamble.run)
    `CRZ_START(u_sync.hist_erase)
    `CRZ_START(u_sync.sum_part_a)
    `CRZ_START(u_sync.sum_part_b)
    `CRZ_START(u_sync.sum_part_n)
    `CRZ_START(u_sync.dist_a)
    `CRZ_START(u_sync.dist_b)
    `CRZ_START(u_sync.known)
    `CRZ_START(u_sync.hit_a)
    `CRZ_START(u_sync.hit_b)
  end

  // Follow the extra word down the pipeline. It carries start and base zero, and the sector
  // state stays idle because no sector start can pass it.
  always_comb begin
    if (u_gold.s1_valid != u_mutant.s1_valid) begin
      assert (u_mutant.s1_valid && !u_gold.s1_start && u_gold.s1_base == '0);
      assert (u_gold.s1_code == '0 && u_gold.s1_erase == '0 && u_gold.s1_y == '0);
      assert (!u_gold.s2_valid && !u_gold.s3_valid && !u_gold.s4_valid);
      assert (!u_gold.s2_start && !u_gold.s3_start && !u_gold.s4_start);
      assert (u_gold.s5_base == '0 && u_gold.state == SECTOR_IDLE);
      assert (!u_gold.u_preamble.stage_start && !u_gold.u_preamble.armed);
      assert (u_gold.u_preamble.prev_code == 1'b0 && u_gold.u_preamble.stage_base == '0);
      assert (u_gold.u_preamble.stage_trail == '0 && u_gold.u_preamble.stage_all == '0);
      assert (u_gold.u_preamble.stage_erased == '0 && u_gold.u_preamble.stage_code == '0);
      assert (u_gold.u_sync.hist_code == '0);
    end
    if (u_gold.s2_valid != u_mutant.s2_valid) begin
      assert (u_mutant.s2_valid && !u_gold.s2_start && u_gold.s2_base == '0);
      assert (!u_gold.s3_valid && !u_gold.s4_valid);
      assert (!u_gold.s3_start && !u_gold.s4_start);
      assert (u_gold.s5_base == '0 && u_gold.state == SECTOR_IDLE);
    end
    if (u_gold.s3_valid != u_mutant.s3_valid) begin
      assert (u_mutant.s3_valid && !u_gold.s3_start && u_gold.s3_base == '0);
      assert (!u_gold.s4_valid && !u_gold.s4_start);
      assert (u_gold.s5_base == '0 && u_gold.state == SECTOR_IDLE);
    end
    if (u_gold.s4_valid != u_mutant.s4_valid) begin
      assert (u_mutant.s4_valid && !u_gold.s4_start && u_gold.s4_base == '0);
      assert (u_gold.s5_base == '0 && u_gold.state == SECTOR_IDLE);
    end
    if (u_gold.s5_valid != u_mutant.s5_valid) begin
      assert (u_mutant.s5_valid && u_gold.state == SECTOR_IDLE);
    end
  end

  // Keep the preamble detector disarmed while its run or flags differ, because only a sector
  // start arms it and that start clears the run.
  always_comb begin
    if (u_gold.u_preamble.stage_valid != u_mutant.u_preamble.stage_valid) begin
      assert (u_mutant.u_preamble.stage_valid && u_gold.u_preamble.stage_erased == '0);
      assert (!u_gold.u_preamble.stage_start && !u_gold.u_preamble.armed);
    end
    if (u_gold.u_preamble.prev_erase != u_mutant.u_preamble.prev_erase) begin
      assert (!u_gold.u_preamble.stage_start && !u_gold.u_preamble.armed);
    end
    if (u_gold.u_preamble.stage_trail != u_mutant.u_preamble.stage_trail ||
        u_gold.u_preamble.stage_all != u_mutant.u_preamble.stage_all) begin
      assert (!u_gold.u_preamble.stage_start && !u_gold.u_preamble.armed);
    end
    if (u_gold.u_preamble.run != u_mutant.u_preamble.run) begin
      assert (!u_gold.u_preamble.armed);
    end
  end

  // Keep the sector idle while the sync history or its pipeline differ, because a sector start
  // erases the history in both copies.
  always_comb begin
    if (u_gold.u_sync.hist_erase != u_mutant.u_sync.hist_erase) begin
      assert (!u_gold.s1_start || u_gold.s1_valid);
      assert (!u_gold.s2_start && !u_gold.s3_start && !u_gold.s4_start);
      assert (u_gold.state == SECTOR_IDLE);
    end
    if (u_gold.u_sync.sum_part_a != u_mutant.u_sync.sum_part_a ||
        u_gold.u_sync.sum_part_b != u_mutant.u_sync.sum_part_b ||
        u_gold.u_sync.sum_part_n != u_mutant.u_sync.sum_part_n) begin
      assert (!u_gold.s2_start && !u_gold.s3_start && !u_gold.s4_start);
      assert (u_gold.state == SECTOR_IDLE);
    end
    if (u_gold.u_sync.dist_a != u_mutant.u_sync.dist_a ||
        u_gold.u_sync.dist_b != u_mutant.u_sync.dist_b ||
        u_gold.u_sync.known != u_mutant.u_sync.known) begin
      assert (!u_gold.s3_start && !u_gold.s4_start && u_gold.state == SECTOR_IDLE);
    end
    if (u_gold.u_sync.hit_a != u_mutant.u_sync.hit_a ||
        u_gold.u_sync.hit_b != u_mutant.u_sync.hit_b) begin
      assert (!u_gold.s4_start && u_gold.state == SECTOR_IDLE);
    end
  end

  // Reach the differences that the relation allows
  always_comb begin
    cover (u_gold.s5_valid != u_mutant.s5_valid);
    cover (u_gold.u_preamble.run != u_mutant.u_preamble.run);
    cover (u_gold.u_sync.hit_a != u_mutant.u_sync.hit_a);
    cover (u_gold.u_sync.hit_b != u_mutant.u_sync.hit_b);
  end

endmodule

`undef CRZ_SAME
`undef CRZ_START
