// Sector manager testbench

module crz_mgr_tb #(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS,
    parameter int unsigned Z = crz_pkg::LDPC_Z
);
  import crz_pkg::*;

  // Data field of the code at lifting size Z, the sector format at 256
  localparam int unsigned SHORTEN = 222 * Z / 256;
  localparam int unsigned CODE_BITS = 152 * Z;
  localparam int unsigned INFO_BITS = 137 * Z;
  localparam int unsigned FIELD_BITS = CODE_BITS - SHORTEN;
  localparam int unsigned FIELD_BLOCKS = Z / 2;
  localparam int unsigned FIELD_FRAME = FRAME_LEAD + FIELD_BITS + POSTAMBLE_BITS;

  localparam int unsigned FRAME_WORDS = (FIELD_FRAME + LANES - 1) / LANES;
  localparam int unsigned DATA_WORDS = (FIELD_BITS + LANES - 1) / LANES;

  // The schedule keeps the product's frame length at every Z
  localparam int unsigned SCHEDULE_WORDS = (FRAME_BITS + LANES - 1) / LANES;
  localparam int DEADLINE_CLOCKS = (LANES == 8) ? 14600 : 29200;
  localparam int STOP_MARGIN = 600;
  localparam int SECTOR_PERIOD = SCHEDULE_WORDS + 53;
  localparam int SD_LATENCY = 250;
  localparam int ITER_CLOCKS = 540;
  localparam int STOP_LATENCY = 300;
  // The testbench sees the output slots change a few clocks apart from the manager
  localparam int STALL_SLACK = 6;

  typedef struct {
    int          seq;
    int          zone;
    bit          captured;
    bit          has_data;
    crz_result_e result;
    int          llr_slot;
    int          grant_cycle;
    int          converge;
    int          cap;
    int          erased;
    int          corrected;
    int          sd_delay;
    bit          short_frame;
    bit          expect_aborted;
    int          converge2;
    bit          replayed;
    bit          final_ok;
    int          final_iters;
    int          final_corrected;
    bit          expired;
    bit          decoded;
  } sector_t;

  typedef struct {
    int slot;
    int seq;
    int release_at;
    int words;
  } llr_job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   seed = 1;
  string scenario = "basic";

  crz_cfg_if cfg (.clk(clk));
  crz_fmt_mgr_if fmt (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame (.clk(clk));
  crz_llr_if #(.LANES(LANES)) live_llr (.clk(clk));
  crz_llr_if #(.LANES(LANES)) replay_llr (.clk(clk));
  crz_frame_if #(.LANES(LANES)) replay (.clk(clk));
  crz_dec_job_if job (.clk(clk));
  crz_llr_rd_if #(.Z(Z)) llr_rd (.clk(clk));
  crz_col_wr_if #(
      .W(LLR_W),
      .Z(Z)
  ) ext (
      .clk(clk)
  );
  crz_desc_if desc (.clk(clk));
  crz_retain_if retain (.clk(clk));
  logic status_lost;

  crz_sector_manager #(
      .LANES(LANES),
      .SLOTS(SLOTS),
      .Z    (Z)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .fmt       (fmt),
      .frame     (frame),
      .live_llr  (live_llr),
      .replay_llr(replay_llr),
      .replay    (replay),
      .job       (job),
      .llr_rd    (llr_rd),
      .ext       (ext),
      .desc       (desc),
      .retain     (retain),
      .status_lost(status_lost)
  );

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors < 25) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Sectors by sequence number, and the expected descriptor order
  sector_t     sector[int];
  int          desc_order[$];
  int          seq_next = 1;
  int          llr_busy[SLOTS];
  int          sample_used = 0;
  int          retained_seq = -1;
  // Stop times, moved while the read port holds both output slots with finished sectors
  int stop_at[int];
  int stall_moved[int];
  bit closed_seq[int];

  // Erasure ranges of each sector and the codeword bits they zero
  localparam int ERASE_GUARD = 8;
  int range_first[int][$];
  int range_last[int][$];
  bit zero_cw[int][];
  int ranged_sectors = 0;
  bit ranges_enabled = 1;
  // Longest erase pass the testbench draws, in clocks, before a ready job must be taken
  localparam int ERASE_SLACK = 700;

  // Re-decode of the retained sector
  typedef struct {
    int seq;
    bit ok;
    int iters;
    int zone;
    int erased;
    int corrected;
  } redecode_result_t;

  bit               redecode_open = 0;
  int               redecode_seq_tb = -1;
  int               redecode_zone_tb = 0;
  crz_retry_e       redecode_retry_tb = RETRY_NORMAL;
  int               redecode_cap_tb = 0;
  int               redecode_converge = 0;
  bit               redecode_cut_allowed = 0;
  int               redecode_slot_tb = -1;
  int               redecode_runs = 0;
  int               redecode_cuts = 0;
  int               redecode_cancels = 0;
  bit               redecode_in_decoder = 0;

  // Decoder held off so that jobs pile up, and the job expected next
  bit               decoder_hold = 0;
  int               expect_next_job = -1;
  int               load_delay_tb = 0;
  redecode_result_t redecode_expect[$];
  logic signed [LLR_W-1:0] sector_llr[int][];
  logic signed [LLR_W-1:0] inverse[int][];
  logic [LANES-1:0][EQ_W:0] sector_frame[int][];
  logic signed [LLR_W-1:0] sector_ext[int][];

  // Independent position map: recording order to codeword bit
  int          codeword_pos[FIELD_BITS];

  function automatic void build_map();
    int d, v, p;
    d = 0;
    v = 0;
    p = 0;
    for (int b = 0; b < int'(FIELD_BLOCKS); b++) begin
      for (int s = 0; s < int'(BLOCK_CODEWORDS); s++) begin
        for (int k = 0; k < int'(MOD_OUT_W); k++) codeword_pos[d++] = SHORTEN + v++;
        if (s < int'(BLOCK_CODEWORDS) - 1) begin
          for (int k = 0; k < int'(PARITY_GROUP); k++) codeword_pos[d++] = INFO_BITS + p++;
        end
      end
    end
    while (d < int'(FIELD_BITS)) codeword_pos[d++] = SHORTEN + v++;
    if (v != int'(INFO_BITS - SHORTEN) || p != int'(LDPC_ROWS * Z)) $fatal(1, "map totals wrong");
  endfunction

  // Format model: request slots, send the frame and the record
  int llr_queue_release[$];
  llr_job_t llr_queue[$];

  task automatic send_sector(int converge, int cap, int short_bits, int sd_delay,
                             crz_retry_e retry, int converge2 = 0, int cap2 = 4,
                             bit record_after_fill = 1'b0);
    sector_t s;
    bit ok;
    int slot;
    int words;
    s.seq = seq_next++;
    s.zone = int'($urandom_range(0, 15));
    s.converge = converge;
    s.cap = cap;
    s.erased = int'($urandom_range(0, 16383));
    s.corrected = int'($urandom_range(0, 65535));
    s.sd_delay = sd_delay;
    s.short_frame = short_bits > 0;
    s.expect_aborted = 0;
    s.llr_slot = -1;
    s.converge2 = converge2;
    s.replayed = 0;
    s.final_ok = 0;
    s.final_iters = 0;
    s.final_corrected = 0;
    s.expired = 0;
    s.decoded = 0;

    // Request and take the answer
    @(negedge clk);
    fmt.alloc_req = 1'b1;
    @(negedge clk);
    fmt.alloc_req = 1'b0;
    if (!fmt.alloc_ack) fail("no acknowledge one clock after the request");
    ok = fmt.alloc_ok;
    slot = int'(fmt.alloc_llr_slot);
    s.grant_cycle = cycle;
    stop_at[s.seq] = cycle + DEADLINE_CLOCKS - STOP_MARGIN;
    check_grant(ok, slot);
    s.captured = ok;
    s.has_data = ok && !s.short_frame;
    s.result = ok ? RESULT_GOOD : RESULT_OVERRUN;
    if (ok && s.short_frame) s.result = RESULT_GATE_ERROR;
    if (ok) begin
      s.llr_slot = slot;
      llr_busy[slot] = s.seq;
      sample_used++;
    end
    sector[s.seq] = s;
    desc_order.push_back(s.seq);

    // Stream the frame
    words = s.short_frame ? (short_bits + LANES - 1) / LANES : FRAME_WORDS;
    if (ok) begin
      logic [LANES-1:0][EQ_W:0] stored[];
      llr_job_t lj;
      lj.slot = slot;
      lj.seq = s.seq;
      lj.release_at = cycle + sd_delay;
      lj.words = s.short_frame ? words : int'(DATA_WORDS);
      llr_queue.push_back(lj);
      stored = new[words];
      for (int k = 0; k < words; k++) begin
        frame.valid = 1'b1;
        frame.first = (k == 0);
        frame.last = (k == words - 1);
        frame.llr_slot = 2'(slot);
        frame.ctx = '0;
        frame.ctx.seq = SEQ_W'(s.seq);
        frame.ctx.zone = ZONE_W'(s.zone);
        frame.ctx.retry = retry;
        frame.ctx.dec.cap_first = ITER_W'(cap);
        frame.ctx.dec.cap_first_ext = ITER_W'(cap);
        frame.ctx.dec.cap_second = ITER_W'(cap2);
        frame.ctx.dec.cap_second_ext = ITER_W'(cap2);
        for (int i = 0; i < LANES; i++) begin
          if (k * LANES + i < int'(FIELD_FRAME)) begin
            frame.y[i] = 8'($urandom());
            frame.erase[i] = 1'($urandom_range(0, 1));
          end else begin
            frame.y[i] = '0;
            frame.erase[i] = 1'b0;
          end
          stored[k][i] = {frame.erase[i], frame.y[i]};
        end
        @(negedge clk);
      end
      frame.valid = 1'b0;
      frame.first = 1'b0;
      frame.last = 1'b0;
      sector_frame[s.seq] = stored;
    end else begin
      repeat (FRAME_WORDS) @(negedge clk);
    end
    repeat (4) @(negedge clk);

    // Hold the record until the slot has filled, well past the manager's write latency
    if (record_after_fill) begin
      while (!llr_done.exists(s.seq)) @(negedge clk);
      repeat (50) @(negedge clk);
    end
    make_ranges(s.seq);
    send_record(s.seq, s.captured, s.has_data, s.result, s.erased);
    if (s.captured && drop_next_record) begin
      drop_record(s.seq);
      return;
    end
    if (s.captured) begin
      if (s.short_frame) sample_used--;
      rec_done[s.seq] = cycle;
      note_ready(s.seq);
    end
  endtask

  // Scale a product distance in data bits to the data field at Z
  function automatic int unsigned scaled(int unsigned distance);
    return (distance * Z + 255) / 256;
  endfunction

  // Draw sorted, disjoint erasure ranges, sometimes none, sometimes at the ends of the data
  function automatic void make_ranges(int seq);
    int count, pos, first, last;
    bit [FIELD_BITS-1:0] zero_data;
    count = ($urandom_range(0, 3) == 0 || !ranges_enabled) ? 0 : int'($urandom_range(1, 16));
    pos = ($urandom_range(0, 3) == 0) ? 0 : int'($urandom_range(0, scaled(2000)));
    range_first[seq] = {};
    range_last[seq] = {};
    for (int i = 0; i < count && pos < int'(FIELD_BITS); i++) begin
      first = pos;
      last = first + int'($urandom_range(0, (i == count - 1) ? scaled(3000) : scaled(160)));
      if (i == count - 1 && $urandom_range(0, 3) == 0) last = int'(FIELD_BITS) - 1;
      if (last >= int'(FIELD_BITS)) last = int'(FIELD_BITS) - 1;
      range_first[seq].push_back(first);
      range_last[seq].push_back(last);
      pos = last + 2 + int'($urandom_range(0, scaled(2400)));
    end
    if (range_first[seq].size() != 0) ranged_sectors++;

    // Widen by the guard and map to codeword bits
    zero_data = '0;
    foreach (range_first[seq][i]) begin
      for (int d = range_first[seq][i] - ERASE_GUARD; d <= range_last[seq][i] + ERASE_GUARD; d++) begin
        if (d >= 0 && d < int'(FIELD_BITS)) zero_data[d] = 1'b1;
      end
    end
    zero_cw[seq] = new[CODE_BITS];
    for (int d = 0; d < int'(FIELD_BITS); d++) zero_cw[seq][codeword_pos[d]] = zero_data[d];
  endfunction

  // Records leave in gate order, as the format unit sends them
  typedef struct {
    int          seq;
    bit          captured;
    bit          has_data;
    crz_result_e result;
    int          erased;
  } record_t;

  record_t record_wait[int];
  int      record_next = 1;

  task automatic send_record(int seq, bit captured, bit has_data, crz_result_e result,
                             int erased);
    record_t r;
    r.seq = seq;
    r.captured = captured;
    r.has_data = has_data;
    r.result = result;
    r.erased = erased;
    record_wait[seq] = r;
    while (record_wait.exists(seq)) @(negedge clk);
  endtask

  always @(negedge clk) begin
    if (record_wait.exists(record_next)) begin
      record_t r;
      r = record_wait[record_next];
      record_wait.delete(record_next);
      record_next++;
      fmt.rec_valid <= 1'b1;
      fmt.rec_seq <= SEQ_W'(r.seq);
      fmt.rec_zone <= ZONE_W'(sector.exists(r.seq) ? sector[r.seq].zone : 0);
      fmt.rec_result <= r.result;
      fmt.rec_captured <= r.captured;
      fmt.rec_has_data <= r.has_data;
      fmt.rec_erased_bits <= 14'(r.erased);
      fmt.rec_range_count <= '0;
      fmt.rec_ranges <= '0;
      if (range_first.exists(r.seq)) begin
        fmt.rec_range_count <= 5'(range_first[r.seq].size());
        foreach (range_first[r.seq][i]) begin
          fmt.rec_ranges[i].first <= POS_W'(range_first[r.seq][i]);
          fmt.rec_ranges[i].last  <= POS_W'(range_last[r.seq][i]);
        end
      end
    end else begin
      fmt.rec_valid <= 1'b0;
    end
  end

  task automatic send_nodata(crz_result_e result);
    sector_t s;
    s.captured = 0;
    s.has_data = 0;
    s.grant_cycle = 0;
    s.converge = 0;
    s.cap = 0;
    s.erased = 0;
    s.corrected = 0;
    s.sd_delay = 0;
    s.short_frame = 0;
    s.expect_aborted = 0;
    s.converge2 = 0;
    s.replayed = 0;
    s.final_ok = 0;
    s.final_iters = 0;
    s.final_corrected = 0;
    s.expired = 0;
    s.decoded = 0;
    s.seq = seq_next++;
    s.zone = int'($urandom_range(0, 15));
    s.result = result;
    s.llr_slot = -1;
    sector[s.seq] = s;
    desc_order.push_back(s.seq);
    @(negedge clk);
    send_record(s.seq, 1'b0, 1'b0, result, 0);
  endtask

  // Expected grant from the testbench's own slot count
  function automatic void check_grant(bit ok, int slot);
    int free_llr;
    bit expect_ok;
    free_llr = 0;
    for (int i = 0; i < int'(SLOTS); i++) if (llr_busy[i] == 0) free_llr++;
    expect_ok = (free_llr > 0) && (sample_used + ((retained_seq >= 0) ? 1 : 0) < 4);
    if (ok != expect_ok) begin
      fail($sformatf("grant %0d, expected %0d (free LLR slots %0d, samples used %0d)", ok,
                     expect_ok, free_llr, sample_used));
    end
    if (ok && llr_busy[slot] != 0) fail($sformatf("LLR slot %0d granted twice", slot));
  endfunction

  // Soft detector model
  initial begin
    live_llr.valid = 1'b0;
    live_llr.first = 1'b0;
    live_llr.last = 1'b0;
    live_llr.llr = '0;
    live_llr.llr_slot = '0;
    replay_llr.valid = 1'b0;
    replay_llr.first = 1'b0;
    replay_llr.last = 1'b0;
    replay_llr.llr = '0;
    replay_llr.llr_slot = '0;
    forever begin
      @(negedge clk);
      if (llr_queue.size() != 0) begin
        int pick;
        pick = 0;
        for (int i = 1; i < llr_queue.size(); i++) begin
          if (llr_queue[i].release_at < llr_queue[pick].release_at) pick = i;
        end
        if (llr_queue[pick].release_at <= cycle) begin
          llr_job_t lj;
          logic signed [LLR_W-1:0] values[];
          lj = llr_queue[pick];
          llr_queue.delete(pick);
          values = new[FIELD_BITS];
          for (int d = 0; d < int'(FIELD_BITS); d++) values[d] = LLR_W'($urandom_range(0, 62) - 31);
          set_llr(lj.seq, values);
          for (int k = 0; k < lj.words; k++) begin
            live_llr.valid = 1'b1;
            live_llr.first = (k == 0);
            live_llr.last = (k == lj.words - 1);
            live_llr.llr_slot = 2'(lj.slot);
            for (int i = 0; i < LANES; i++) begin
              int d;
              d = k * LANES + i;
              live_llr.llr[i] = (d < int'(FIELD_BITS)) ? values[d] : '0;
            end
            @(negedge clk);
            if (cfg.chan_rst) break;
          end
          live_llr.valid = 1'b0;
          live_llr.first = 1'b0;
          live_llr.last = 1'b0;
          if (!cfg.chan_rst) begin
            llr_done[lj.seq] = cycle;
            note_ready(lj.seq);
          end
        end
      end
    end
  end

  // Decoder model
  int  jobs_seen = 0;
  int  stops_seen = 0;
  int  job_deadline_order_errors = 0;
  int  stopped_ext_jobs = 0;
  bit  first_stopped[int];
  bit  first_write_ext[int];
  int  first_taken[int];
  int  first_iters[int];

  initial begin
    job.req_ready = 1'b0;
    job.done_valid = 1'b0;
    job.done = '0;
    llr_rd.en = 1'b0;
    llr_rd.slot = '0;
    llr_rd.col = '0;
    forever begin
      crz_dec_job_t req;
      int seq, iters, stop_cycle, iter_start;
      bit ok;
      bit is_redecode_job;
      @(negedge clk);
      while (decoder_hold) @(negedge clk);
      job.req_ready = 1'b1;

      // Take no job while held, even one that is ready before the hold
      while (!job.req_valid || cfg.chan_rst || decoder_hold) begin
        job.req_ready = !decoder_hold;
        @(negedge clk);
      end
      job.req_ready = 1'b1;
      @(posedge clk);
      req = job.req;
      @(negedge clk);
      job.req_ready = 1'b0;
      jobs_seen++;
      seq = int'(req.seq);
      is_redecode_job = redecode_open && seq == redecode_seq_tb && closed_seq.exists(seq);
      if (expect_next_job >= 0) begin
        $display("first job after the hold: sector %0d, expected %0d", seq, expect_next_job);
        if (seq != expect_next_job) fail($sformatf("job %0d taken before %0d", seq, expect_next_job));
        expect_next_job = -1;
      end
      if (is_redecode_job) check_redecode_job(req);
      else check_job(req);
      if (!is_redecode_job && !req.second) begin
        first_write_ext[seq] = req.write_ext;
        first_taken[seq] = cycle;
      end

      // Read every column and compare with the position map
      fork
        begin
          for (int c = 0; c < int'(LDPC_COLS); c++) begin
            llr_rd.en = 1'b1;
            llr_rd.slot = req.llr_slot;
            llr_rd.col = LDPC_COL_W'(c);
            @(negedge clk);
          end
          llr_rd.en = 1'b0;
        end
        begin
          @(negedge clk);
          for (int c = 0; c < int'(LDPC_COLS); c++) begin
            @(negedge clk);
            check_column(seq, c);
          end
        end
      join

      // Iterate until converged, capped or stopped
      iters = 0;
      ok = 0;
      stop_cycle = -1;
      iter_start = cycle + 1;

      // Stall a slow job before its first iteration, and end the stall at a stop as the decoder
      // ends its wait phase
      repeat (is_redecode_job ? 0 : load_delay_tb) begin
        @(negedge clk);
        if (job.stop && stop_cycle < 0) stop_cycle = cycle;
        if (cfg.chan_rst || stop_cycle >= 0) break;
      end
      if (cfg.chan_rst) continue;

      // Run one iteration for a cap of 0, as the decoder does
      while (iters < ((req.cap == '0) ? 1 : int'(req.cap)) && stop_cycle < 0) begin
        repeat (ITER_CLOCKS) begin
          @(negedge clk);
          if (job.stop && stop_cycle < 0) stop_cycle = cycle;
          if (cfg.chan_rst || stop_cycle >= 0) break;
        end
        if (cfg.chan_rst) break;
        iters++;
        if (is_redecode_job) begin
          if (redecode_converge > 0 && iters >= redecode_converge) begin
            ok = 1;
            break;
          end
          if (stop_cycle >= 0) break;
          continue;
        end
        if (!req.second && sector[seq].converge > 0 && iters >= sector[seq].converge ||
            req.second && sector[seq].converge2 > 0 && iters >= sector[seq].converge2) begin
          ok = 1;
          break;
        end
        if (stop_cycle >= 0) break;
      end
      if (cfg.chan_rst) continue;
      if (!is_redecode_job && !req.second) first_iters[seq] = iters;
      if (is_redecode_job) begin
        finish_redecode_job(req, ok, iters, stop_cycle >= 0);
        continue;
      end
      if (stop_cycle >= 0) begin
        stops_seen++;
        while (cycle < stop_cycle + STOP_LATENCY) @(negedge clk);
      end else repeat (150) @(negedge clk);
      check_stop(seq, stop_cycle, iter_start);

      // Write the extrinsic of every column
      if (req.write_ext) begin
        logic signed [LLR_W-1:0] extrinsic[];
        extrinsic = new[CODE_BITS];
        for (int c = 0; c < int'(LDPC_COLS); c++) begin
          ext.valid = 1'b1;
          ext.slot = req.ap_slot;
          ext.col = LDPC_COL_W'(c);
          for (int i = 0; i < int'(Z); i++) begin
            extrinsic[c*Z+i] = LLR_W'($urandom_range(0, 62) - 31);
            ext.data[i] = extrinsic[c*Z+i];
          end
          @(negedge clk);
        end
        ext.valid = 1'b0;
        sector_ext[seq] = extrinsic;
      end
      job.done_valid = 1'b1;
      job.done.llr_slot = req.llr_slot;
      job.done.syndrome_ok = ok;
      job.done.iters = ITER_W'(iters);
      job.done.corrected_bits = 16'(sector[seq].corrected);
      sector[seq].final_ok = ok;
      sector[seq].decoded = 1;
      sector[seq].final_iters = iters;
      sector[seq].final_corrected = sector[seq].corrected;
      @(negedge clk);
      job.done_valid = 1'b0;
      if (!ok && !req.second && req.write_ext && stop_cycle < 0) begin
        if (!expect_replay.exists(seq)) expect_replay[seq] = cycle;
      end else begin
        if (!ok && !req.second && req.write_ext) begin
          first_stopped[seq] = 1;
          stopped_ext_jobs++;
          $display("first pass of %0d with its extrinsic stopped at cycle %0d, stop time %0d",
                   seq, stop_cycle, stop_at[seq]);
        end
        close_sector(seq, ok);
      end
    end
  end

  int expect_replay[int];


  function automatic bit holds_output(int seq);
    return out_owner[0] == seq || out_owner[1] == seq;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !cfg.chan_rst && out_owner[0] != 0 && out_owner[1] != 0 &&
        closed_seq.exists(out_owner[0]) && closed_seq.exists(out_owner[1])) begin
      foreach (ready_since[seq]) begin
        if (!holds_output(seq)) begin
          stop_at[seq]++;
          stall_moved[seq] = 1;
        end
      end
    end
  end

  function automatic void close_sector(int seq, bit ok);
    closed_seq[seq] = 1;
    if (sector[seq].llr_slot >= 0) llr_busy[sector[seq].llr_slot] = 0;
    if (!ok && retained_seq < 0) retained_seq = seq;
    sample_used--;
  endfunction

  // Predict a replay that is dropped because its deadline is too close
  localparam int REPLAY_CLOCKS = int'(SCHEDULE_WORDS) + 400;
  localparam int MIN_DECODE_CLOCKS = 900;
  bit replay_busy_tb = 0;

  always @(negedge clk) begin
    if (rst_n && !cfg.chan_rst) begin
      int closing[$];
      closing.delete();
      foreach (expect_replay[seq]) begin
        if ((!replay_busy_tb && stop_at[seq] - cycle < REPLAY_CLOCKS + MIN_DECODE_CLOCKS) ||
            cycle >= stop_at[seq] + 3) begin
          closing.push_back(seq);
        end
      end
      foreach (closing[i]) begin
        expect_replay.delete(closing[i]);
        close_sector(closing[i], 1'b0);
      end

      // A ready sector that the decoder has not taken by its stop time is closed
      closing.delete();
      foreach (ready_since[seq]) begin
        if (cycle >= stop_at[seq] + (stall_moved.exists(seq) ? STALL_SLACK : 0) &&
            !(job.req_valid && int'(job.req.seq) == seq)) begin
          closing.push_back(seq);
        end
      end
      foreach (closing[i]) begin
        ready_since.delete(closing[i]);
        sector[closing[i]].expired = 1;
        sector[closing[i]].final_ok = 0;
        close_sector(closing[i], 1'b0);
      end
    end
  end

  // Replay soft detector model
  int replay_seq = -1;
  int replay_words = 0;
  int replay_consumed = 0;
  int replay_cut_words = 0;
  bit replay_redecode = 0;

  always @(posedge clk) begin
    if (rst_n && !cfg.chan_rst && replay.valid && replay.ready) begin
      if (replay.first) begin
        replay_busy_tb = 1;
        replay_consumed = 0;
        replay_cut_words = 0;
        replay_seq = int'(replay.ctx.seq);
        replay_redecode = redecode_open && replay_seq == redecode_seq_tb &&
            closed_seq.exists(replay_seq);
        fork
          automatic int seq = replay_seq;
          automatic int slot = int'(replay.llr_slot);
          begin
            repeat (SD_LATENCY) @(negedge clk);
            emit_replay(seq, slot);
          end
        join_none
        replay_words = 0;
        if (replay_redecode) begin
          redecode_runs++;
          redecode_slot_tb = int'(replay.llr_slot);
          if (!sector_frame.exists(replay_seq)) fail("re-decode of a sector without samples");
          if (replay.ctx.zone != ZONE_W'(redecode_zone_tb) ||
              replay.ctx.retry != redecode_retry_tb) begin
            fail("re-decode context does not follow the command");
          end
        end else if (!sector.exists(replay_seq) || !sector_frame.exists(replay_seq) ||
            !sector_ext.exists(replay_seq)) begin
          fail($sformatf("replay of unknown or unprepared sector %0d", replay_seq));
          replay_seq = -1;
        end else if (first_stopped.exists(replay_seq) || cycle >= stop_at[replay_seq]) begin
          fail($sformatf("replay of %0d at cycle %0d, after its stop time %0d", replay_seq, cycle,
                         stop_at[replay_seq]));
          replay_seq = -1;
        end else begin
          sector[replay_seq].replayed = 1;
          expect_replay.delete(replay_seq);
          if (int'(replay.llr_slot) != sector[replay_seq].llr_slot) begin
            fail("replay names the wrong LLR slot");
          end
        end
      end
      if (replay_seq >= 0) begin
        check_replay_word(replay_seq, replay_words, replay_redecode);
        replay_words++;
        replay_consumed = replay_words;
        if (replay.last) begin
          if (replay_words != int'(FRAME_WORDS)) begin
            if (replay_redecode && redecode_cut_allowed) begin
              redecode_cuts++;
              replay_cut_words = replay_words;
            end else begin
              fail($sformatf("replay of %0d has %0d words", replay_seq, replay_words));
            end
          end
          replay_consumed = int'(FRAME_WORDS) + 64;
          replay_seq = -1;
        end
      end
    end
  end

  always @(negedge clk) replay.ready <= ($urandom_range(0, 3) != 0);

  function automatic void check_replay_word(int seq, int k, bit zero_apriori);
    for (int i = 0; i < LANES; i++) begin
      int f, d;
      logic signed [LLR_W-1:0] expect_apriori;
      f = k * LANES + i;
      d = f - int'(FRAME_LEAD);
      expect_apriori = (d >= 0 && d < int'(FIELD_BITS) && !zero_apriori) ?
          sector_ext[seq][codeword_pos[d]] : '0;
      if (d >= 0 && d < int'(FIELD_BITS) && zero_cw.exists(seq) && zero_cw[seq][codeword_pos[d]]) begin
        expect_apriori = '0;
      end
      if ({replay.erase[i], replay.y[i]} != sector_frame[seq][k][i] ||
          replay.apriori[i] != expect_apriori) begin
        fail($sformatf("replay of %0d frame bit %0d: sample %0h apriori %0d, expected %0h and %0d",
                       seq, f, {replay.erase[i], replay.y[i]}, $signed(replay.apriori[i]),
                       sector_frame[seq][k][i], expect_apriori));
      end
    end
    if (replay.first != (k == 0) ||
        (replay.last != (k == int'(FRAME_WORDS) - 1) && !(zero_apriori && redecode_cut_allowed))) begin
      fail($sformatf("replay of %0d word %0d first or last", seq, k));
    end
  endfunction

  task automatic emit_replay(int seq, int slot);
    logic signed [LLR_W-1:0] values[];
    bit cut;
    values = new[FIELD_BITS];
    for (int d = 0; d < int'(FIELD_BITS); d++) values[d] = LLR_W'($urandom_range(0, 62) - 31);
    set_llr(seq, values);
    cut = 0;
    for (int k = 0; k < int'(DATA_WORDS); k++) begin
      while (replay_consumed < k + 30 && !cfg.chan_rst) begin
        replay_llr.valid = 1'b0;
        @(negedge clk);
      end

      // End a cut frame early, as a soft detector ends a short frame
      cut = replay_cut_words > 0 && k + 1 >= replay_cut_words;
      replay_llr.valid = 1'b1;
      replay_llr.first = (k == 0);
      replay_llr.last = (k == int'(DATA_WORDS) - 1) || cut;
      replay_llr.llr_slot = 2'(slot);
      for (int i = 0; i < LANES; i++) begin
        int d;
        d = k * LANES + i;
        replay_llr.llr[i] = (d < int'(FIELD_BITS)) ? values[d] : '0;
      end
      @(negedge clk);
      if (cfg.chan_rst || cut) break;
    end
    replay_llr.valid = 1'b0;
    replay_llr.first = 1'b0;
    replay_llr.last = 1'b0;
    replay_busy_tb = 0;
    if (!cfg.chan_rst && !closed_seq.exists(seq)) begin
      llr_done[seq] = cycle;
      rec_done[seq] = cycle;
      ready_since[seq] = cycle;
    end
  endtask

  function automatic void check_column(int seq, int c);
    for (int i = 0; i < int'(Z); i++) begin
      int pos;
      logic signed [LLR_W-1:0] expect_value;
      pos = c * int'(Z) + i;
      if (pos < int'(SHORTEN)) expect_value = LLR_W'(31);
      else expect_value = 'x;
      if (pos >= int'(SHORTEN) && sector_llr.exists(seq)) expect_value = column_value(seq, pos);
      if (pos >= int'(SHORTEN) && zero_cw.exists(seq) && zero_cw[seq][pos]) expect_value = '0;
      if (llr_rd.data[i] !== expect_value) begin
        fail($sformatf("sector %0d codeword bit %0d: LLR %0d, expected %0d", seq, pos,
                       $signed(llr_rd.data[i]), expect_value));
        return;
      end
    end
  endfunction

  function automatic logic signed [LLR_W-1:0] column_value(int seq, int pos);
    return inverse[seq][pos];
  endfunction

  // Place fresh LLRs at their codeword bits
  function automatic void set_llr(int seq, logic signed [LLR_W-1:0] values[]);
    logic signed [LLR_W-1:0] table_value[];
    table_value = new[CODE_BITS];
    for (int d = 0; d < int'(FIELD_BITS); d++) table_value[codeword_pos[d]] = values[d];
    sector_llr[seq] = values;
    inverse[seq] = table_value;
  endfunction

  // Earliest deadline among ready sectors
  int ready_since[int];
  int record_seen[int];

  function automatic void check_job(crz_dec_job_t req);
    int seq;
    seq = int'(req.seq);
    if (!sector.exists(seq)) begin
      fail($sformatf("job for unknown sequence %0d", seq));
      return;
    end
    if (int'(req.llr_slot) != sector[seq].llr_slot) fail("job names the wrong LLR slot");
    if (!req.second && int'(req.cap) != sector[seq].cap) fail("job cap");
    if (req.second && !sector[seq].replayed) fail("second pass without a replay");
    foreach (ready_since[other]) begin
      if (other != seq && ready_since[other] < cycle - ERASE_SLACK &&
          stop_at[other] + STALL_SLACK < stop_at[seq]) begin
        fail($sformatf("job %0d chosen while %0d with an earlier deadline was ready", seq,
                       other));
        job_deadline_order_errors++;
      end
    end
    ready_since.delete(seq);
  endfunction

  function automatic void check_stop(int seq, int stop_cycle, int iter_start);
    int expect_stop;
    int slack;
    expect_stop = stop_at[seq];
    if (expect_stop < iter_start) expect_stop = iter_start;
    slack = stall_moved.exists(seq) ? STALL_SLACK : 0;
    if (stop_cycle < 0 && expect_stop + slack < cycle - STOP_LATENCY) begin
      fail($sformatf("no stop for %0d, expected at %0d", seq, expect_stop));
    end
    if (stop_cycle >= 0 && (stop_cycle > expect_stop + slack || stop_cycle < expect_stop - slack)) begin
      fail($sformatf("stop for %0d at %0d, expected %0d", seq, stop_cycle, expect_stop));
    end
  endfunction

  // Note when a sector becomes ready
  int llr_done[int];
  int rec_done[int];

  function automatic void note_ready(int seq);
    if (!llr_done.exists(seq) || !rec_done.exists(seq)) return;
    if (sector[seq].short_frame) begin
      if (sector[seq].llr_slot >= 0 && llr_busy[sector[seq].llr_slot] == seq) begin
        llr_busy[sector[seq].llr_slot] = 0;
      end
      return;
    end
    ready_since[seq] = (llr_done[seq] > rec_done[seq]) ? llr_done[seq] : rec_done[seq];
  endfunction

  // Read output model
  int  stall_until = 0;
  int  out_owner[2] = '{0, 0};
  int  descs_seen = 0;

  initial begin
    desc.ready = 1'b0;
    desc.free_valid = 1'b0;
    desc.free_slot = 1'b0;
  end

  always @(negedge clk) begin
    desc.ready <= (cycle >= stall_until) && ($urandom_range(0, 3) != 0);
  end

  // Count dropped statuses
  bit drop_next_record = 0;
  int drops_expected = 0;
  int status_lost_seen = 0;

  always @(posedge clk) begin
    if (rst_n && status_lost) status_lost_seen++;
  end

  // Expect no descriptor and no job for a captured sector whose record is dropped
  function automatic void drop_record(int seq);
    drops_expected++;
    drop_next_record = 0;
    for (int i = 0; i < desc_order.size(); i++) begin
      if (desc_order[i] == seq) begin
        desc_order.delete(i);
        break;
      end
    end
    sector[seq].short_frame = 1;
    sector[seq].has_data = 0;
    sample_used--;
    rec_done[seq] = cycle;
    note_ready(seq);
  endfunction

  always @(posedge clk) begin
    if (rst_n && desc.valid && desc.ready) begin
      crz_desc_t d;
      int seq;
      d = desc.desc;
      seq = int'(d.seq);
      descs_seen++;
      if (redecode_expect.size() != 0 && seq == redecode_expect[0].seq &&
          (desc_order.size() == 0 || desc_order[0] != seq)) begin
        check_redecode_desc(d, redecode_expect.pop_front());
      end else if (desc_order.size() == 0) fail("descriptor with nothing owed");
      else begin
        int expect_seq;
        expect_seq = desc_order.pop_front();
        if (expect_replay.exists(seq)) fail($sformatf("seq %0d finished without its replay", seq));
        if (seq != expect_seq) fail($sformatf("descriptor %0d, expected %0d", seq, expect_seq));
        else check_desc(d, sector[seq]);
      end
      if (d.has_data) fork
        automatic int slot = int'(d.out_slot);
        begin
          repeat (1100) @(negedge clk);
          desc.free_valid = 1'b1;
          desc.free_slot = 1'(slot);
          @(negedge clk);
          desc.free_valid = 1'b0;
        end
      join_none
    end
  end

  function automatic void check_desc(crz_desc_t d, sector_t s);
    if (s.expect_aborted) begin
      if (d.result != RESULT_ABORTED || d.has_data) fail($sformatf("seq %0d not aborted", s.seq));
      return;
    end
    if (d.zone != ZONE_W'(s.zone)) fail($sformatf("seq %0d zone", s.seq));
    if (!s.has_data) begin
      if (d.has_data || d.result != s.result) begin
        fail($sformatf("seq %0d: has_data %0d result %0d, expected no data and %0d", s.seq,
                       d.has_data, d.result, s.result));
      end
      return;
    end
    if (s.expired && !s.decoded) begin
      if (d.has_data || d.result != RESULT_UNCORRECTABLE) begin
        fail($sformatf("seq %0d expired before decoding: has_data %0d result %0d", s.seq,
                       d.has_data, d.result));
      end
      return;
    end
    if (!d.has_data) fail($sformatf("seq %0d lost its data", s.seq));
    if (s.final_ok) begin
      if (d.result != RESULT_GOOD || !d.syndrome_ok || d.local_iters != ITER_W'(s.final_iters)) begin
        fail($sformatf("seq %0d: result %0d iters %0d, expected good in %0d", s.seq, d.result,
                       d.local_iters, s.final_iters));
      end
    end else begin
      if (d.result != RESULT_UNCORRECTABLE || d.syndrome_ok ||
          d.local_iters != ITER_W'(s.final_iters)) begin
        fail($sformatf("seq %0d: result %0d iters %0d, expected uncorrectable after %0d", s.seq,
                       d.result, d.local_iters, s.final_iters));
      end
      if (d.retained != (retained_seq == s.seq)) begin
        fail($sformatf("seq %0d retained flag %0d, retained sector %0d", s.seq, d.retained, retained_seq));
      end
    end
    if (d.global_iters != ((s.replayed && !s.expired) ? 2'd2 : 2'd1) ||
        d.erased_bits != 14'(s.erased) ||
        d.corrected_bits != 16'(s.corrected)) begin
      fail($sformatf("seq %0d counts", s.seq));
    end
  endfunction

  // Re-decode jobs, results and descriptors
  function automatic void check_redecode_job(crz_dec_job_t req);
    if (int'(req.cap) != redecode_cap_tb) begin
      fail($sformatf("re-decode cap %0d, expected %0d", req.cap, redecode_cap_tb));
    end
    if (req.second || req.write_ext) fail("re-decode job asks for a second pass");
    if (int'(req.llr_slot) != redecode_slot_tb) fail("re-decode job names the wrong LLR slot");
    foreach (ready_since[other]) begin
      if (ready_since[other] < cycle - 20) begin
        fail($sformatf("re-decode job chosen while live sector %0d was ready", other));
      end
    end
    redecode_in_decoder = 1;
  endfunction

  task automatic finish_redecode_job(crz_dec_job_t req, bit ok, int iters, bit stopped);
    redecode_result_t r;
    repeat (stopped ? STOP_LATENCY - ITER_CLOCKS / 2 : 150) @(negedge clk);
    job.done_valid = 1'b1;
    job.done.llr_slot = req.llr_slot;
    job.done.syndrome_ok = ok;
    job.done.iters = ITER_W'(iters);
    job.done.corrected_bits = 16'(sector[int'(req.seq)].corrected ^ 16'h00ff);
    @(negedge clk);
    job.done_valid = 1'b0;
    redecode_in_decoder = 0;
    if (stopped) begin
      if (!redecode_cut_allowed) fail("re-decode job stopped without a live grant or release");
      redecode_cancels++;
      out_owner[req.out_slot] = 0;
      return;
    end
    r.seq = int'(req.seq);
    r.ok = ok;
    r.iters = iters;
    r.zone = redecode_zone_tb;
    r.erased = sector[r.seq].erased;
    r.corrected = sector[r.seq].corrected ^ 16'h00ff;
    redecode_expect.push_back(r);
  endtask

  function automatic void check_redecode_desc(crz_desc_t d, redecode_result_t r);
    $display("re-decode of %0d reported at cycle %0d: result %0d after %0d iterations", r.seq,
             cycle, d.result, d.local_iters);
    if (!d.has_data || !d.retained || d.global_iters != 2'd1 ||
        d.local_iters != ITER_W'(r.iters) || d.syndrome_ok != r.ok ||
        d.result != (r.ok ? RESULT_GOOD : RESULT_UNCORRECTABLE) || d.zone != ZONE_W'(r.zone) ||
        d.erased_bits != 14'(r.erased) || d.corrected_bits != 16'(r.corrected)) begin
      fail($sformatf("re-decode descriptor of %0d: data %0d retained %0d global %0d local %0d result %0d zone %0d",
                     r.seq, d.has_data, d.retained, d.global_iters, d.local_iters, d.result,
                     d.zone));
    end
  endfunction

  // Output slots are never shared
  always @(posedge clk) begin
    if (rst_n && job.req_valid && job.req_ready) begin
      if (out_owner[job.req.out_slot] != 0 && out_owner[job.req.out_slot] != int'(job.req.seq)) begin
        fail($sformatf("output slot %0d given to %0d while %0d holds it", job.req.out_slot,
                       job.req.seq, out_owner[job.req.out_slot]));
      end
      out_owner[job.req.out_slot] = int'(job.req.seq);
    end
    if (rst_n && desc.free_valid && !cfg.chan_rst) out_owner[desc.free_slot] = 0;
  end

  // Scenarios
  task automatic run_basic(int count);
    $display("back-to-back sectors that converge: %0d", count);
    for (int n = 0; n < count; n++) begin
      fork
        send_sector(int'($urandom_range(1, 4)), 8, 0, SD_LATENCY, RETRY_NORMAL);
      join_none
      if (n % 4 == 1) begin
        repeat (100) @(negedge clk);
        send_nodata(RESULT_SYNC_MISSED);
      end
      if (n % 5 == 3) begin
        repeat (300) @(negedge clk);
        send_nodata(RESULT_GATE_OVERLAP);
      end
      wait_sector_period();
    end
    $display("a sector cut by an early gate fall");
    send_sector(2, 8, 5000, SD_LATENCY, RETRY_NORMAL);
    repeat (200) @(negedge clk);
    send_sector(2, 8, 0, SD_LATENCY, RETRY_NORMAL);
    wait_sector_period();
    $display("a cut sector whose record arrives after its slot has filled");
    send_sector(2, 8, 3000, 20, RETRY_NORMAL, 0, 4, 1'b1);
    repeat (200) @(negedge clk);
    send_sector(2, 8, 0, SD_LATENCY, RETRY_NORMAL);
  endtask

  task automatic wait_sector_period();
    int start;
    start = cycle;
    while (cycle < start + SECTOR_PERIOD - 10) @(negedge clk);
  endtask

  task automatic run_deadline(int count);
    $display("back-to-back sectors that never converge: %0d", count);
    for (int n = 0; n < count; n++) begin
      fork
        send_sector(0, 63, 0, SD_LATENCY, (n % 2) ? RETRY_EXTENDED : RETRY_NORMAL);
      join_none
      wait_sector_period();
    end
  endtask

  task automatic run_order();
    $display("late LLRs make a younger sector ready first");
    fork
      send_sector(0, 6, 0, 3500, RETRY_NORMAL);
    join_none
    wait_sector_period();
    fork
      send_sector(1, 6, 0, SD_LATENCY, RETRY_NORMAL);
    join_none
    wait_sector_period();
    fork
      send_sector(2, 6, 0, SD_LATENCY, RETRY_NORMAL);
    join_none
    wait_sector_period();
    send_sector(1, 6, 0, SD_LATENCY, RETRY_NORMAL);
  endtask

  task automatic run_replay(int count);
    $display("sectors that fail the first pass and converge after a replay: %0d", count);
    for (int n = 0; n < count; n++) begin
      fork
        send_sector(0, 2, 0, SD_LATENCY, RETRY_NORMAL, (n % 3 == 2) ? 0 : int'($urandom_range(1, 2)),
                    (n % 3 == 2) ? 2 : 4);
      join_none
      wait_sector_period();
    end
  endtask

  task automatic run_expire();
    $display("a long first pass makes an older sector pass its stop time while waiting");
    fork
      send_sector(0, 2, 0, SD_LATENCY, RETRY_NORMAL, 1, 4);
    join_none
    wait_sector_period();
    fork
      send_sector(0, 9, 0, SD_LATENCY, RETRY_NORMAL);
    join_none
    wait_sector_period();
    fork
      send_sector(1, 4, 0, SD_LATENCY, RETRY_NORMAL);
    join_none
    wait_sector_period();
    send_sector(1, 4, 0, SD_LATENCY, RETRY_NORMAL);
  endtask

  task automatic run_stopped();
    int start;
    $display("a first pass that writes its extrinsic is stopped at its stop time");
    load_delay_tb = (LANES == 8) ? 9000 : 19000;
    fork
      send_sector(0, 2, 0, SD_LATENCY, RETRY_NORMAL, 1, 4);
    join_none
    start = cycle;
    while (stopped_ext_jobs == 0 && cycle < start + 2 * DEADLINE_CLOCKS) @(negedge clk);
    if (stopped_ext_jobs != 1) fail("setup: no first pass with its extrinsic was stopped");
    load_delay_tb = 0;
    $display("a sector that converges in the freed slots");
    wait_sector_period();
    send_sector(1, 2, 0, SD_LATENCY, RETRY_NORMAL);
  endtask

  // A first-pass cap of 0 is timed and run as a cap of 1
  task automatic run_cap_zero();
    int need;
    int roomy;
    int tight;
    int start;

    need = int'(LDPC_COLS) + REPLAY_CLOCKS + MIN_DECODE_CLOCKS + ITER_CLOCKS;
    $display("a first pass with a cap of 0 needs %0d clocks before its stop time", need);

    // Decode one sector with room for a replay
    roomy = seq_next;
    send_sector(0, 0, 0, SD_LATENCY, RETRY_NORMAL, 1, 4);
    start = cycle;
    while (!closed_seq.exists(roomy) && cycle < start + 2 * DEADLINE_CLOCKS) @(negedge clk);

    // Offer the next one in the middle of the clocks that the iteration needs
    decoder_hold = 1;
    tight = seq_next;
    fork
      send_sector(0, 0, 0, SD_LATENCY, RETRY_NORMAL, 1, 4);
    join_none
    start = cycle;
    while (!stop_at.exists(tight) && cycle < start + SECTOR_PERIOD) @(negedge clk);
    if (!stop_at.exists(tight)) fail("setup: no slot for the second sector");
    while (stop_at.exists(tight) && cycle < stop_at[tight] - need + ITER_CLOCKS / 2) @(negedge clk);
    decoder_hold = 0;
    start = cycle;
    while (!closed_seq.exists(tight) && cycle < start + 2 * DEADLINE_CLOCKS) @(negedge clk);

    foreach (first_write_ext[seq]) begin
      $display("sector %0d: first pass taken %0d clocks before its stop time, %0d iterations,",
               seq, stop_at[seq] - first_taken[seq], first_iters[seq],
               " extrinsic %0d", first_write_ext[seq]);
    end
    if (!first_write_ext.exists(roomy) || !first_write_ext.exists(tight)) begin
      fail("setup: a first pass with a cap of 0 was never taken");
    end else begin
      if (stop_at[tight] - first_taken[tight] >= need ||
          stop_at[tight] - first_taken[tight] < need - ITER_CLOCKS)
        fail("setup: the second first pass was not taken inside the iteration clocks");
      if (!first_write_ext[roomy]) fail("cap 0 with room for a replay sent without its extrinsic");
      if (first_write_ext[tight]) fail("cap 0 timed as no iteration: extrinsic asked without room");
      if (!sector[roomy].replayed) fail("cap 0 with room for a replay got no replay");
      if (sector[tight].replayed) fail("cap 0 without room for a replay was replayed");
    end
  endtask

  task automatic run_edf();
    int start;
    $display("a second pass and a younger first pass ready together, the second pass ready later");
    ranges_enabled = 0;
    fork
      send_sector(0, 1, 0, SD_LATENCY, RETRY_NORMAL, 1, 4);
    join_none
    fork
      begin
        while (jobs_seen < 1) @(negedge clk);
        decoder_hold = 1;
        $display("decoder held from cycle %0d", cycle);
      end
    join_none
    wait_sector_period();
    fork
      send_sector(1, 4, 0, SD_LATENCY, RETRY_NORMAL);
    join_none
    start = cycle;
    while (!(ready_since.exists(1) && ready_since.exists(2)) && cycle < start + 6 * SECTOR_PERIOD) begin
      @(negedge clk);
    end
    repeat (100) @(negedge clk);
    if (!(ready_since.exists(1) && ready_since.exists(2))) begin
      fail("setup: the two jobs never became ready together");
    end else begin
      $display("sector 1 second pass ready at %0d with stop %0d, sector 2 ready at %0d with stop %0d",
               ready_since[1], stop_at[1], ready_since[2], stop_at[2]);
      if (!(ready_since[2] < ready_since[1] && stop_at[1] < stop_at[2] && cycle + 500 < stop_at[1]))
      begin
        fail("setup: the two jobs are not ready together in the intended order");
      end
    end
    expect_next_job = 1;
    decoder_hold = 0;
    $display("decoder released at cycle %0d", cycle);
    wait_sector_period();
  endtask

  task automatic run_overrun();
    $display("read output stalled for a long time");
    stall_until = cycle + 9 * SECTOR_PERIOD;
    for (int n = 0; n < 9; n++) begin
      fork
        send_sector(1, 4, 0, SD_LATENCY, RETRY_NORMAL);
      join_none
      wait_sector_period();
    end
  endtask

  // Fill the descriptor queue and its output register with records without data while the read
  // output is stalled, so that the record of the next captured sector is dropped
  task automatic run_status_lost();
    $display("read output stalled while the descriptor queue fills");
    stall_until = cycle + 3 * SECTOR_PERIOD;
    for (int n = 0; n < 17; n++) send_nodata(RESULT_SYNC_MISSED);
    drop_next_record = 1;
    send_sector(1, 4, 0, SD_LATENCY, RETRY_NORMAL);
    while (cycle < stall_until) @(negedge clk);
    $display("read output released, %0d descriptors owed", desc_order.size());
    for (int n = 0; n < 3; n++) begin
      fork
        send_sector(1, 4, 0, SD_LATENCY, RETRY_NORMAL);
      join_none
      wait_sector_period();
    end
  endtask

  task automatic run_reset();
    $display("soft reset with sectors in flight");
    for (int n = 0; n < 3; n++) begin
      fork
        send_sector(2, 8, 0, SD_LATENCY, RETRY_NORMAL);
      join_none
      wait_sector_period();
    end
    repeat (5000) @(negedge clk);
    cfg.chan_rst = 1'b1;
    out_owner[0] = 0;
    out_owner[1] = 0;
    llr_queue.delete();
    foreach (sector[s]) begin
      bit owed;
      owed = 0;
      foreach (desc_order[i]) if (desc_order[i] == s) owed = 1;
      if (owed) sector[s].expect_aborted = 1;
    end
    for (int i = 0; i < int'(SLOTS); i++) llr_busy[i] = 0;
    sample_used = 0;
    retained_seq = -1;
    ready_since.delete();
    repeat (CHAN_RESET_CLOCKS) @(negedge clk);
    cfg.chan_rst = 1'b0;
    $display("traffic after the reset");
    for (int n = 0; n < 3; n++) begin
      fork
        send_sector(1, 8, 0, SD_LATENCY, RETRY_NORMAL);
      join_none
      wait_sector_period();
    end
  endtask

  // Issue a re-decode command and check its answer
  task automatic redecode_command(int seq, bit expect_refused);
    bit was_busy;
    was_busy = retain.busy;
    @(negedge clk);
    retain.redecode_cmd = 1'b1;
    retain.redecode_seq = SEQ_W'(seq);
    @(negedge clk);
    retain.redecode_cmd = 1'b0;
    if (retain.refused != expect_refused) begin
      fail($sformatf("re-decode of %0d: refused %0d, expected %0d", seq, retain.refused,
                     expect_refused));
    end
    if (!expect_refused) begin
      if (!retain.busy) fail("accepted re-decode not busy");
      redecode_open = 1;
      redecode_seq_tb = seq;
    end else if (retain.busy != was_busy) fail("refused re-decode changed the busy flag");
  endtask

  task automatic set_redecode(int bank, int zone, crz_retry_e retry, int cap, int converge);
    retain.redecode_bank = 1'(bank);
    retain.redecode_zone = ZONE_W'(zone);
    retain.redecode_retry = retry;
    redecode_zone_tb = zone;
    redecode_retry_tb = retry;
    redecode_cap_tb = cap;
    redecode_converge = converge;
  endtask

  task automatic wait_redecode_end(int bound);
    int start;
    start = cycle;
    while (retain.busy && cycle < start + bound) @(negedge clk);
    if (retain.busy) fail($sformatf("re-decode still busy after %0d clocks", bound));
    redecode_open = 0;
    $display("re-decode ended at cycle %0d: runs %0d, cut replays %0d, stopped jobs %0d", cycle,
             redecode_runs, redecode_cuts, redecode_cancels);
  endtask

  task automatic run_retain();
    int runs_before;
    $display("uncorrectable sectors and the retained slot");
    for (int n = 0; n < 3; n++) begin
      fork
        send_sector(0, 3, 0, SD_LATENCY, RETRY_NORMAL);
      join_none
      wait_sector_period();
    end
    repeat (6000) @(negedge clk);
    if (!retain.retained || int'(retain.retained_seq) != retained_seq) fail("retained slot state");

    $display("re-decode with a wrong sequence number, and while not allowed");
    cfg.glb.redecode_allowed = 1'b1;
    redecode_command(retained_seq + 7, 1'b1);
    cfg.glb.redecode_allowed = 1'b0;
    redecode_command(retained_seq, 1'b1);
    cfg.glb.redecode_allowed = 1'b1;

    $display("re-decode in another zone with extended caps, then a command while busy");
    cfg.bank[1] = '0;
    cfg.bank[1].dec.cap_first = ITER_W'(5);
    cfg.bank[1].dec.cap_first_ext = ITER_W'(7);
    set_redecode(1, 9, RETRY_EXTENDED, 7, 2);
    redecode_command(retained_seq, 1'b0);
    redecode_command(retained_seq, 1'b1);
    wait_redecode_end(40000);
    if (redecode_expect.size() != 1 && descs_seen == 0) fail("re-decode result missing");
    if (!retain.retained) fail("retained slot lost after a re-decode");

    $display("re-decode cut in its replay by live reads, restarted after them");
    cfg.bank[0] = '0;
    cfg.bank[0].dec.cap_first = ITER_W'(4);
    cfg.bank[0].dec.cap_first_ext = ITER_W'(9);
    set_redecode(0, 3, RETRY_NORMAL, 4, 0);
    redecode_cut_allowed = 1;
    runs_before = redecode_runs;
    redecode_command(retained_seq, 1'b0);
    if (Z == LDPC_Z) begin
      repeat (2000) @(negedge clk);
    end else begin

      // Send at the start of the replay, because a reduced frame replays in a few hundred clocks
      int start;
      start = cycle;
      while (!(replay_seq >= 0 && replay_redecode) && cycle < start + 20000) @(negedge clk);
      if (replay_seq < 0) fail("re-decode replay never started");
    end
    for (int n = 0; n < 3; n++) begin
      fork
        send_sector(1, 8, 0, SD_LATENCY, RETRY_NORMAL);
      join_none
      wait_sector_period();
    end
    wait_redecode_end(80000);
    if (redecode_cuts == 0) fail("no re-decode replay was cut");
    if (redecode_runs < runs_before + 2) fail("re-decode did not restart");

    $display("re-decode stopped in the decoder by a live read");
    redecode_command(retained_seq, 1'b0);
    begin
      int start;
      start = cycle;
      while (!redecode_in_decoder && cycle < start + 20000) @(negedge clk);
      if (!redecode_in_decoder) fail("re-decode never reached the decoder");
    end
    repeat (200) @(negedge clk);
    fork
      send_sector(1, 8, 0, SD_LATENCY, RETRY_NORMAL);
    join_none
    wait_redecode_end(80000);
    if (redecode_cancels == 0) fail("no re-decode job was stopped");

    $display("release while a re-decode runs");
    redecode_command(retained_seq, 1'b0);
    repeat (1500) @(negedge clk);
    retain.release_cmd = 1'b1;
    @(negedge clk);
    retain.release_cmd = 1'b0;
    wait_redecode_end(3000);
    if (retain.retained) fail("retained slot not released");
    retained_seq = -1;
    redecode_cut_allowed = 0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("scenario=%s", scenario));
    void'($urandom(seed));
    $display("sector manager test, %0d lanes, scenario %s, seed %0d", LANES, scenario, seed);
    if (Z != LDPC_Z || SLOTS != LLR_SLOTS) begin
      $display("reduced manager: lifting size %0d, %0d LLR slots, data field %0d bits", Z, SLOTS,
               FIELD_BITS);
    end
    build_map();
    cfg.chan_rst = 1'b0;
    cfg.glb = '0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    fmt.alloc_req = 1'b0;
    frame.valid = 1'b0;
    frame.first = 1'b0;
    frame.last = 1'b0;
    frame.y = '0;
    frame.erase = '0;
    frame.apriori = '0;
    frame.llr_slot = '0;
    frame.ctx = '0;
    frame.ready = 1'b1;
    ext.valid = 1'b0;
    ext.slot = 1'b0;
    ext.col = '0;
    ext.data = '0;
    retain.release_cmd = 1'b0;
    retain.redecode_cmd = 1'b0;
    retain.redecode_seq = '0;
    retain.redecode_bank = 1'b0;
    retain.redecode_zone = '0;
    retain.redecode_retry = RETRY_NORMAL;
    for (int i = 0; i < int'(SLOTS); i++) llr_busy[i] = 0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (scenario)
      "deadline": run_deadline(6);
      "replay": run_replay(6);
      "expire": run_expire();
      "order": run_order();
      "edf": run_edf();
      "cap_zero": run_cap_zero();
      "stopped": run_stopped();
      "overrun": run_overrun();
      "reset": run_reset();
      "status_lost": run_status_lost();
      "retain": run_retain();
      default: run_basic(8);
    endcase

    begin
      int quiet;
      quiet = 0;
      while (desc_order.size() != 0 && quiet < 8 * SECTOR_PERIOD) begin
        @(negedge clk);
        quiet++;
      end
    end
    repeat (2000) @(negedge clk);
    if (desc_order.size() != 0) fail($sformatf("%0d descriptors missing", desc_order.size()));
    if (redecode_expect.size() != 0) fail("re-decode descriptor missing");
    if (expect_next_job >= 0) fail("the expected job was never taken");
    $display("status drops: %0d reported, %0d expected", status_lost_seen, drops_expected);
    if (status_lost_seen != drops_expected) fail("status drops reported differ from the expected");

    // A stalled read port must not make a captured sector uncorrectable
    if (scenario == "overrun") begin
      int captured;
      captured = 0;
      foreach (sector[s]) begin
        if (sector[s].has_data) begin
          captured++;
          if (sector[s].expired || !sector[s].decoded) begin
            fail($sformatf("seq %0d was closed during the read stall", s));
          end
        end
      end
      $display("captured sectors decoded after the stall: %0d", captured);
      if (captured == 0) fail("no sector was captured");
    end
    $display("sectors %0d with erasure ranges %0d, jobs %0d, stops %0d, descriptors %0d, errors %0d",
             seq_next - 1, ranged_sectors, jobs_seen, stops_seen, descs_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
