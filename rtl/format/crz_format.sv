// Format unit

module crz_format #(
    parameter int unsigned LANES = 8
) (
    input  logic               clk,
    input  logic               rst_n,
           crz_cfg_if.unit     cfg,
           crz_gate_if.dst     gate,
           crz_decision_if.dst dec,
           crz_acq_if.src      acq,
           crz_frame_if.src    frame,
           crz_fmt_mgr_if.fmt  mgr,
    output logic               release_bank_valid,
    output logic               release_bank
);
  import crz_pkg::*;

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned FRAME_DELAY = (288 + LANES - 1) / LANES + 12;
  localparam int unsigned DEPTH = FRAME_DELAY - 4;
  localparam int unsigned WAIT_W = $clog2(DEPTH + 1);
  localparam int unsigned ENTRIES = 16;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned SPAN_W = 18;
  localparam int unsigned NOMINAL_B = DATA_OFFSET - 1;
  // Window A runs to the nominal end of mark B plus one mark length plus the late margin
  localparam int unsigned SEARCH_LAST = NOMINAL_B + SYNC_BITS;
  // Without a detection, window B opens no earlier than the first position the search can reach
  localparam int unsigned BLIND_FIRST = NOMINAL_B - (FRAME_LEAD - 1);
  localparam int unsigned NOMINAL_FIRST = NOMINAL_B - (FRAME_LEAD - 1);
  localparam int unsigned NOMINAL_A = NOMINAL_B - GAP_BITS - SYNC_BITS;
  // Keep every match inside the frame delay line of either build
  localparam int unsigned RANGE_FLOOR = 95;
  localparam logic [POS_W-1:0] BASE_MAX = POS_W'(2 ** POS_W - 2 * LANES);

  typedef enum logic [2:0] {
    SECTOR_IDLE,
    SECTOR_SEARCH,
    SECTOR_WAIT_FIRST,
    SECTOR_CAPTURE,
    SECTOR_CLOSED
  } sector_state_e;

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [ZONE_W-1:0] zone;
    crz_result_e       result;
    logic              captured;
    logic              has_data;
    logic              complete;
  } gate_entry_t;

  logic                                             chan_rst;

  // Decision-side sector context
  logic                                             dec_prev_valid;
  logic                                             x_last;
  logic             [       POS_W-1:0]              base_count;
  logic             [       POS_W-1:0]              dec_base;
  logic             [       LANES-1:0]              dec_code;
  crz_fmt_param_t                                   fmt_param;
  logic                                             sector_bank;
  logic             [      ZONE_W-1:0]              sector_zone;
  crz_retry_e                                       sector_retry;
  logic             [     ENTRY_W-1:0]              sector_entry;
  logic                                             sector_orphan;

  // Pipeline stages
  logic                                             s1_valid;
  logic                                             s1_start;
  logic             [       POS_W-1:0]              s1_base;
  logic             [       LANES-1:0]              s1_code;
  logic             [       LANES-1:0]              s1_erase;
  logic             [       LANES-1:0][   EQ_W-1:0] s1_y;
  logic                                             s2_valid;
  logic                                             s2_start;
  logic             [       POS_W-1:0]              s2_base;
  logic                                             s3_valid;
  logic                                             s3_start;
  logic             [       POS_W-1:0]              s3_base;
  logic                                             s4_valid;
  logic                                             s4_start;
  logic             [       POS_W-1:0]              s4_base;
  logic                                             s5_valid;
  logic             [       POS_W-1:0]              s5_base;

  // Preamble and windows
  logic                                             pre_found;
  logic             [       POS_W-1:0]              pre_pos;
  logic                                             pre_flagged;
  logic                                             pre_anchor_code;
  logic                                             pre_expired;
  logic             [       LANES-1:0]              hit_a;
  logic             [       LANES-1:0]              hit_b;
  logic                                             nominal_valid;
  logic                                             nominal_has_a;
  logic             [       POS_W-1:0]              force_lead;
  logic             [       POS_W-1:0]              force_lead_back;
  logic             [       POS_W-1:0]              force_first;
  logic signed      [      SPAN_W-1:0]              mark_a_low;
  logic signed      [      SPAN_W-1:0]              mark_a_high;
  logic signed      [      SPAN_W-1:0]              mark_b_low;
  logic signed      [      SPAN_W-1:0]              mark_b_high;
  logic signed      [      SPAN_W-1:0]              blind_low;
  logic             [       LANES-1:0]              range_a;
  logic             [       LANES-1:0]              range_b;
  logic             [       LANES-1:0]              range_blind;
  logic                                             window_a_valid;
  logic                                             window_b_valid;
  logic signed      [      SPAN_W-1:0]              high_b;

  // Search decision
  sector_state_e                                    state;
  logic             [       LANES-1:0]              take_a;
  logic             [       LANES-1:0]              take_b;
  logic             [       LANES-1:0]              match;
  logic                                             match_any;
  logic                                             match_is_a;
  logic             [       POS_W-1:0]              match_pos;
  logic                                             window_b_over;
  logic             [       LANES-1:0]              in_behind;
  logic                                             behind_any;
  logic                                             behind_is_a;
  logic             [       POS_W-1:0]              behind_pos;
  logic                                             behind_held;
  logic             [       POS_W-1:0]              behind_first;
  logic                                             window_a_start;
  logic                                             behind_take;
  logic                                             force_sync;
  logic                                             framed_now;
  logic             [       POS_W-1:0]              frame_first_now;
  logic             [       POS_W-1:0]              frame_first;
  logic             [       POS_W-1:0]              frame_end;
  logic             [       POS_W-1:0]              frame_first_use;
  logic             [       POS_W-1:0]              s4_last_pos;
  logic                                             first_arrived;
  logic                                             end_arrived;
  logic                                             gate_fell;
  logic                                             request_now;
  logic             [             1:0]              request_age;
  logic                                             captured;
  logic                                             fell_pending;
  logic             [       POS_W-1:0]              fell_count;
  logic             [      WAIT_W-1:0]              request_delta;
  logic             [      WAIT_W-1:0]              request_wait;
  crz_ctx_t                                         request_ctx;
  logic             [             1:0]              granted_slot;

  // Frame push
  logic                                             push;
  logic             [      WAIT_W-1:0]              push_wait;
  logic             [       POS_W-1:0]              push_count;
  logic                                             shorten;
  logic             [       POS_W-1:0]              shorten_count;
  logic             [       POS_W-1:0]              out_fbase;
  logic                                             out_full;
  logic             [     ENTRY_W-1:0]              out_entry;

  // Erasure summary
  logic                                             erase_done;
  logic                                             erase_full;
  logic             [     ENTRY_W-1:0]              erase_entry;
  logic             [            13:0]              erased_bits;
  logic             [             4:0]              range_count;
  crz_erase_range_t [ERASE_RANGES-1:0]              ranges;

  // Gate entries
  gate_entry_t      [     ENTRIES-1:0]              entry;
  logic             [     ENTRY_W-1:0]              entry_wr;
  logic             [     ENTRY_W-1:0]              entry_rd;
  logic             [       ENTRY_W:0]              entry_used;
  logic             [     ENTRIES-1:0][ENTRY_W-1:0] pending;
  logic             [     ENTRY_W-1:0]              pending_wr;
  logic             [     ENTRY_W-1:0]              pending_rd;
  logic             [       ENTRY_W:0]              pending_used;
  logic                                             gate_take;
  logic                                             gate_event;
  logic                                             pending_pop;
  logic                                             close_now;
  crz_result_e                                      close_result;
  logic                                             close_captured;
  logic                                             emit;

  assign chan_rst = cfg.chan_rst;
  assign acq.preamble = pre_found && !sector_orphan && !chan_rst;

  // Derive code bits
  // Bit 0 is formed with x(-1) = 0 because the level before the gate is unknown. The preamble
  // and sync units leave it out, so it decides nothing.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (i == 0) dec_code[i] = dec.x[0] ^ (dec.tag.start ? 1'b0 : x_last);
      else dec_code[i] = dec.x[i] ^ dec.x[i-1];
    end

    // Clear bit 0 of a restart clock. Its decisions can jump from the open-start output to the
    // track level at lane 0, and the level before lane 0 is then x[0] itself.
    if (dec.restart) dec_code[0] = 1'b0;
  end

  assign dec_base = dec.tag.start ? '0 : base_count;
  assign gate_take = gate.start && !gate.ignore && !chan_rst;

  // An ignored gate pulses ignore without start and still owes a status
  assign gate_event = gate.start || gate.ignore;
  assign pending_pop = dec.valid && dec.tag.start && !chan_rst;

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      dec_prev_valid <= 1'b0;
      x_last <= 1'b0;
      base_count <= '0;
      fmt_param <= '0;
      sector_bank <= 1'b0;
      sector_zone <= '0;
      sector_retry <= RETRY_NORMAL;
      sector_entry <= '0;
      sector_orphan <= 1'b1;
      release_bank_valid <= 1'b0;
      release_bank <= 1'b0;
    end else begin
      dec_prev_valid <= dec.valid;
      release_bank_valid <= dec_prev_valid && !dec.valid;
      release_bank <= sector_bank;
      if (dec.valid) begin
        x_last <= dec.x[LANES-1];
        base_count <= (dec_base >= BASE_MAX) ? dec_base : dec_base + POS_W'(LANES);
      end
      if (pending_pop) begin
        fmt_param <= cfg.bank[dec.tag.bank].fmt;
        sector_bank <= dec.tag.bank;
        sector_zone <= dec.tag.zone;
        sector_retry <= dec.tag.retry;
        sector_orphan <= (pending_used == '0);
        sector_entry <= pending[pending_rd];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      s1_valid <= 1'b0;
      s1_start <= 1'b0;
      s1_base <= '0;
      s1_code <= '0;
      s1_erase <= '0;
      s1_y <= '0;
      s2_valid <= 1'b0;
      s2_start <= 1'b0;
      s2_base <= '0;
      s3_valid <= 1'b0;
      s3_start <= 1'b0;
      s3_base <= '0;
      s4_valid <= 1'b0;
      s4_start <= 1'b0;
      s4_base <= '0;
      s5_valid <= 1'b0;
      s5_base <= '0;
    end else begin
      s1_valid <= dec.valid;
      s1_start <= dec.valid && dec.tag.start;
      s1_base <= dec_base;
      s1_code <= dec_code;
      s1_erase <= dec.erase;
      s1_y <= dec.y;
      s2_valid <= s1_valid;
      s2_start <= s1_start;
      s2_base <= s1_base;
      s3_valid <= s2_valid;
      s3_start <= s2_start;
      s3_base <= s2_base;
      s4_valid <= s3_valid;
      s4_start <= s3_start;
      s4_base <= s3_base;
      s5_valid <= s4_valid;
      if (s4_valid) s5_base <= s4_base;
    end
  end

  crz_format_preamble #(
      .LANES(LANES)
  ) u_preamble (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (chan_rst),
      .in_valid         (s1_valid),
      .in_start         (s1_start),
      .in_base          (s1_base),
      .in_code          (s1_code),
      .in_erase         (s1_erase),
      .threshold        (fmt_param.preamble_threshold),
      .found            (pre_found),
      .expired          (pre_expired),
      .found_pos        (pre_pos),
      .found_flagged    (pre_flagged),
      .found_anchor_code(pre_anchor_code)
  );

  crz_format_sync #(
      .LANES(LANES)
  ) u_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (chan_rst),
      .in_valid    (s1_valid),
      .in_start    (s1_start),
      .in_code     (s1_code),
      .in_erase    (s1_erase),
      .max_distance(fmt_param.sync_max_distance),
      .min_bits    (fmt_param.sync_min_bits),
      .hit_a       (hit_a),
      .hit_b       (hit_b)
  );

  // Place the sync windows
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      nominal_valid <= 1'b0;
      nominal_has_a <= 1'b0;
      force_lead <= '0;
      force_lead_back <= '0;
      force_first <= '0;
      mark_a_low <= '0;
      mark_a_high <= '0;
      mark_b_low <= '0;
      mark_b_high <= '0;
      blind_low <= '0;
      window_a_valid <= 1'b0;
      window_b_valid <= 1'b0;
      high_b <= '0;
    end else begin
      nominal_valid <= 1'b0;

      // Precompute the forced lead of both anchor phases
      force_lead <= (fmt_param.preamble_threshold == '0) ? POS_W'(NOMINAL_FIRST - 1) :
          POS_W'(NOMINAL_FIRST) - POS_W'(fmt_param.preamble_threshold);
      force_lead_back <= (fmt_param.preamble_threshold == '0) ? POS_W'(NOMINAL_FIRST - 2) :
          POS_W'(NOMINAL_FIRST - 1) - POS_W'(fmt_param.preamble_threshold);

      // Precompute the end positions that each mark can take
      // The floors are chosen by comparing sync_early itself, because the unsigned difference
      // wraps for an early margin past the nominal end of mark A.
      mark_a_low <= (int'(fmt_param.sync_early) < int'(NOMINAL_A - RANGE_FLOOR)) ?
          SPAN_W'(NOMINAL_A) - SPAN_W'(fmt_param.sync_early) : SPAN_W'(RANGE_FLOOR);
      mark_a_high <= SPAN_W'(NOMINAL_A + SYNC_BITS) + SPAN_W'(fmt_param.sync_late);
      mark_b_low <= (int'(fmt_param.sync_early) < int'(NOMINAL_B - RANGE_FLOOR)) ?
          SPAN_W'(NOMINAL_B) - SPAN_W'(fmt_param.sync_early) : SPAN_W'(RANGE_FLOOR);
      mark_b_high <= SPAN_W'(SEARCH_LAST) + SPAN_W'(fmt_param.sync_late);
      blind_low <= (int'(fmt_param.sync_early) < int'(NOMINAL_B - BLIND_FIRST)) ?
          SPAN_W'(NOMINAL_B) - SPAN_W'(fmt_param.sync_early) : SPAN_W'(BLIND_FIRST);

      if (s3_start) begin
        window_a_valid <= 1'b0;
        window_b_valid <= 1'b0;
      end
      if (pre_found && !sector_orphan) begin
        nominal_valid <= 1'b1;
        nominal_has_a <= 1'b1;
        // Start a forced frame at the preamble bit of code 0 at or just before the run's anchor,
        // because a gate that opened early shifts the whole sector by the same number of bits.
        // A run after erased bits says nothing about the preamble start, so that frame stays at
        // the nominal place.
        force_first <= pre_flagged ? POS_W'(NOMINAL_FIRST) :
            pre_pos + (pre_anchor_code ? force_lead_back : force_lead);
      end else if (pre_expired && !sector_orphan) begin
        nominal_valid <= 1'b1;
        nominal_has_a <= 1'b0;
        force_first   <= POS_W'(NOMINAL_FIRST);
      end

      // An empty window B that ends with window A closes a detected sector without a match
      if (nominal_valid) begin
        window_a_valid <= nominal_has_a;
        window_b_valid <= 1'b1;
        high_b <= SPAN_W'(SEARCH_LAST) + SPAN_W'(fmt_param.sync_late);
      end
    end
  end

  // Flag the lanes of each mark's range one clock ahead, from s3_base, to keep the range compares
  // out of the framing path
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      range_a <= '0;
      range_b <= '0;
      range_blind <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        logic signed [SPAN_W-1:0] position;
        position = SPAN_W'(s3_base) + SPAN_W'(i);
        range_a[i] <= (position >= mark_a_low) && (position <= mark_a_high);
        range_b[i] <= (position >= mark_b_low) && (position <= mark_b_high);
        range_blind[i] <= position >= blind_low;
      end
    end
  end

  // Find the first match inside a window
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      take_a[i] = hit_a[i] && range_a[i];
      take_b[i] = hit_b[i] && range_b[i];
      match[i]  = (window_a_valid && (take_a[i] || take_b[i])) ||
          (window_b_valid && take_b[i] && range_blind[i]);
    end
  end

  always_comb begin
    match_any  = 1'b0;
    match_is_a = 1'b0;
    match_pos  = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (match[i]) begin
        match_any  = 1'b1;
        match_is_a = window_a_valid && take_a[i];
        match_pos  = s4_base + POS_W'(i);
      end
    end
  end

  // Track the first match before the windows open
  always_comb begin
    behind_any  = 1'b0;
    behind_is_a = 1'b0;
    behind_pos  = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      in_behind[i] = !window_a_valid && !window_b_valid && (take_a[i] || take_b[i]);
      if (in_behind[i]) begin
        behind_any  = 1'b1;
        behind_is_a = take_a[i];
        behind_pos  = s4_base + POS_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      behind_held <= 1'b0;
      behind_first <= '0;
      window_a_start <= 1'b0;
    end else begin
      window_a_start <= nominal_valid && nominal_has_a;
      if (s4_start) begin
        behind_held <= 1'b0;
      end else if (s4_valid && state == SECTOR_SEARCH && behind_any && !behind_held) begin
        behind_held <= 1'b1;
        behind_first <= behind_is_a ? behind_pos + POS_W'(GAP_BITS + SYNC_BITS - FRAME_LEAD + 1) :
            behind_pos - POS_W'(FRAME_LEAD - 1);
      end
    end
  end

  // Take a held match in the first clock of window A, which is one clock after the detected bit
  // reached this stage, to keep the window compare out of the framing path.
  assign behind_take = window_a_start && behind_held;

  assign s4_last_pos = s4_base + POS_W'(LANES - 1);
  assign window_b_over = window_b_valid && (SPAN_W'(s4_last_pos) >= high_b);
  assign force_sync = sector_retry == RETRY_FORCE_SYNC;
  assign framed_now = s4_valid && (state == SECTOR_SEARCH) && (match_any || behind_take ||
      (window_b_over && force_sync));

  always_comb begin
    if (behind_take) begin
      frame_first_now = behind_first;
    end else if (match_any && match_is_a) begin
      frame_first_now = match_pos + POS_W'(GAP_BITS + SYNC_BITS - FRAME_LEAD + 1);
    end else if (match_any) begin
      frame_first_now = match_pos - POS_W'(FRAME_LEAD - 1);
    end else begin
      frame_first_now = force_first;
    end
  end

  // Request slots once the first frame bit is in
  assign frame_first_use = framed_now ? frame_first_now : frame_first;
  assign first_arrived = frame_first_use <= s4_last_pos;
  assign request_now = s4_valid && first_arrived && (framed_now || (state == SECTOR_WAIT_FIRST));
  assign end_arrived = s4_valid && (state == SECTOR_CAPTURE) && (frame_end <= s4_last_pos);
  assign gate_fell = !s4_valid && s5_valid && (state != SECTOR_IDLE) && (state != SECTOR_CLOSED);
  assign request_delta = WAIT_W'((s4_base >> LANE_W) - (frame_first_use >> LANE_W));
  assign request_wait = WAIT_W'(DEPTH - 5) - request_delta;

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      state <= SECTOR_IDLE;
      frame_first <= '0;
      frame_end <= '0;
      request_age <= '0;
      captured <= 1'b0;
      fell_pending <= 1'b0;
      fell_count <= '0;
      request_ctx <= '0;
      mgr.alloc_req <= 1'b0;
      acq.sync <= 1'b0;
      acq.sector_end <= 1'b0;
      close_now <= 1'b0;
      close_result <= RESULT_GOOD;
      close_captured <= 1'b0;
      push <= 1'b0;
      push_wait <= '0;
      push_count <= '0;
      granted_slot <= '0;
      shorten <= 1'b0;
      shorten_count <= '0;
    end else begin
      acq.sync <= framed_now;
      acq.sector_end <= 1'b0;
      mgr.alloc_req <= 1'b0;
      close_now <= 1'b0;
      push <= 1'b0;
      shorten <= 1'b0;
      request_age <= {request_age[0], 1'b0};

      if (s4_start) begin
        state <= sector_orphan ? SECTOR_CLOSED : SECTOR_SEARCH;
        captured <= 1'b0;
        fell_pending <= 1'b0;
      end

      // Frame on a match or by force
      if (framed_now) begin
        frame_first <= frame_first_now;
        frame_end <= frame_first_now + POS_W'(FRAME_BITS - 1);
        state <= SECTOR_WAIT_FIRST;
      end else if (s4_valid && state == SECTOR_SEARCH && window_b_over) begin
        state <= SECTOR_CLOSED;
        acq.sector_end <= 1'b1;
        close_now <= 1'b1;
        close_result <= RESULT_SYNC_MISSED;
        close_captured <= 1'b0;
      end

      if (request_now) begin
        state <= SECTOR_CAPTURE;
        mgr.alloc_req <= 1'b1;
        request_age <= 2'b01;
        push_wait <= request_wait;
        request_ctx.seq <= entry[sector_entry].seq;
        request_ctx.zone <= sector_zone;
        request_ctx.retry <= sector_retry;
        request_ctx.target <= cfg.bank[sector_bank].target;
        request_ctx.sd <= cfg.bank[sector_bank].sd;
        request_ctx.dec <= cfg.bank[sector_bank].dec;
        push_count <= POS_W'(FRAME_BITS);
      end

      // Take the grant
      if (request_age[1]) begin
        granted_slot <= mgr.alloc_llr_slot;
        if (mgr.alloc_ack && mgr.alloc_ok) begin
          captured <= 1'b1;
          push <= 1'b1;
        end
      end

      // Close a completed frame
      if (end_arrived) begin
        state <= SECTOR_CLOSED;
        acq.sector_end <= 1'b1;
        if (!captured) begin
          close_now <= 1'b1;
          close_result <= RESULT_OVERRUN;
          close_captured <= 1'b0;
        end
      end

      // Close on an early gate fall
      if (gate_fell) begin
        state <= SECTOR_CLOSED;
        acq.sector_end <= 1'b1;
        if (state == SECTOR_CAPTURE) begin
          fell_pending <= 1'b1;
          fell_count   <= s5_base + POS_W'(LANES) - frame_first;
        end else begin
          close_now <= 1'b1;
          close_result <= RESULT_GATE_ERROR;
          close_captured <= 1'b0;
        end
      end

      // Settle a fall once the grant is known
      if (fell_pending && request_age == '0) begin
        fell_pending <= 1'b0;
        close_now <= 1'b1;
        close_result <= captured ? RESULT_GATE_ERROR : RESULT_OVERRUN;
        close_captured <= captured;
        if (captured) begin
          shorten <= 1'b1;
          shorten_count <= fell_count;
        end
      end
    end
  end

  crz_format_frame #(
      .LANES  (LANES),
      .DEPTH  (DEPTH),
      .ENTRY_W(ENTRY_W)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (chan_rst),
      .in_valid     (s1_valid),
      .in_y         (s1_y),
      .in_erase     (s1_erase),
      .push         (push),
      .push_wait    (push_wait),
      .push_shift   (frame_first[LANE_W-1:0]),
      .push_count   (push_count),
      .push_slot    (granted_slot),
      .push_ctx     (request_ctx),
      .push_entry   (sector_entry),
      .shorten      (shorten),
      .shorten_count(shorten_count),
      .frame        (frame),
      .out_fbase    (out_fbase),
      .out_full     (out_full),
      .out_entry    (out_entry)
  );

  crz_format_erase #(
      .LANES  (LANES),
      .ENTRY_W(ENTRY_W)
  ) u_erase (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (chan_rst),
      .in_valid   (frame.valid),
      .in_first   (frame.first),
      .in_last    (frame.last),
      .in_erase   (frame.erase),
      .in_fbase   (out_fbase),
      .in_full    (out_full),
      .in_entry   (out_entry),
      .done       (erase_done),
      .done_full  (erase_full),
      .done_entry (erase_entry),
      .erased_bits(erased_bits),
      .range_count(range_count),
      .ranges     (ranges)
  );

  // Keep gate entries in gate order
  assign emit = (entry_used != '0) && entry[entry_rd].complete && !chan_rst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry <= '0;
      entry_wr <= '0;
      entry_rd <= '0;
      entry_used <= '0;
      pending <= '0;
      pending_wr <= '0;
      pending_rd <= '0;
      pending_used <= '0;
    end else if (chan_rst) begin
      for (int e = 0; e < ENTRIES; e++) begin
        entry[e].result   <= RESULT_ABORTED;
        entry[e].captured <= 1'b0;
        entry[e].has_data <= 1'b0;
        entry[e].complete <= 1'b1;
      end
      pending_rd   <= '0;
      pending_wr   <= '0;
      pending_used <= '0;
    end else begin
      if (gate_event && entry_used != (ENTRY_W + 1)'(ENTRIES)) begin
        entry[entry_wr].seq <= gate.seq;
        entry[entry_wr].zone <= gate.tag.zone;
        entry[entry_wr].result <= gate.ignore ? gate.ignore_result : RESULT_GOOD;
        entry[entry_wr].captured <= 1'b0;
        entry[entry_wr].has_data <= 1'b0;
        entry[entry_wr].complete <= gate.ignore;
        entry_wr <= entry_wr + ENTRY_W'(1);
      end
      if (gate_take) begin
        pending[pending_wr] <= entry_wr;
        pending_wr <= pending_wr + ENTRY_W'(1);
      end
      if (pending_pop && pending_used != '0) pending_rd <= pending_rd + ENTRY_W'(1);
      pending_used <= pending_used + (ENTRY_W + 1)'(gate_take) -
          (ENTRY_W + 1)'(pending_pop && pending_used != '0);

      if (close_now) begin
        entry[sector_entry].result   <= close_result;
        entry[sector_entry].captured <= close_captured;
        entry[sector_entry].complete <= 1'b1;
      end
      if (erase_done && erase_full) begin
        entry[erase_entry].captured <= 1'b1;
        entry[erase_entry].has_data <= 1'b1;
        entry[erase_entry].complete <= 1'b1;
      end

      if (emit) entry_rd <= entry_rd + ENTRY_W'(1);
      entry_used <= entry_used + (ENTRY_W + 1)'(gate_event && entry_used != (ENTRY_W + 1)'(ENTRIES))
          - (ENTRY_W + 1)'(emit);
    end
  end

  // Send records
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      mgr.rec_valid <= 1'b0;
      mgr.rec_seq <= '0;
      mgr.rec_zone <= '0;
      mgr.rec_result <= RESULT_GOOD;
      mgr.rec_captured <= 1'b0;
      mgr.rec_has_data <= 1'b0;
      mgr.rec_erased_bits <= '0;
      mgr.rec_range_count <= '0;
      mgr.rec_ranges <= '0;
    end else begin
      mgr.rec_valid <= emit;
      if (emit) begin
        mgr.rec_seq <= entry[entry_rd].seq;
        mgr.rec_zone <= entry[entry_rd].zone;
        mgr.rec_result <= entry[entry_rd].result;
        mgr.rec_captured <= entry[entry_rd].captured;
        mgr.rec_has_data <= entry[entry_rd].has_data;
        mgr.rec_erased_bits <= entry[entry_rd].has_data ? erased_bits : '0;
        mgr.rec_range_count <= entry[entry_rd].has_data ? range_count : '0;
        mgr.rec_ranges <= entry[entry_rd].has_data ? ranges : '0;
      end
    end
  end

endmodule
