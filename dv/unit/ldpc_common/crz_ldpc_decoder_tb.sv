// LDPC decoder testbench

module crz_ldpc_decoder_tb
  import crz_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z
);

  localparam int unsigned N = LDPC_COLS * Z;
  localparam int SHORTEN = int'(crz_ldpc_pkg::shorten_bits(Z));
  localparam int unsigned SECTOR_CLOCKS = 4888;
  localparam int unsigned STOP_BOUND = 64;
  localparam int LOAD_CLOCKS = 160;
  localparam int JOB_TIMEOUT = 40000;
  localparam int ITERATION_CLOCKS = 442;
  localparam int SWITCH_CLOCKS = 48;
  localparam int STOP_DONE_BOUND = 224;

  import "DPI-C" function int tb_ldpc_set_z(input int z);
  import "DPI-C" function int tb_ldpc_shorten();
  import "DPI-C" function int crz_model_ldpc_set_z(input int z);
  import "DPI-C" function int tb_ldpc_prepare(
    input int  seed,
    input int  kind,
    input real snr_db,
    input int  burst
  );
  import "DPI-C" function int tb_ldpc_llr(input int j);
  import "DPI-C" function int tb_ldpc_code_bit(input int j);
  import "DPI-C" function void tb_ldpc_reference(
    input int cap,
    input int max_layers
  );
  import "DPI-C" function int tb_ldpc_ref_hd(input int j);
  import "DPI-C" function int tb_ldpc_ref_ext(input int j);
  import "DPI-C" function int tb_ldpc_ref_iters();
  import "DPI-C" function int tb_ldpc_ref_layers();
  import "DPI-C" function int tb_ldpc_ref_ok();
  import "DPI-C" function int tb_ldpc_ref_corrected();
  import "DPI-C" function int tb_ldpc_ref_syndrome_zero();

  import "DPI-C" function int crz_ldpc_decode_dpi(
    input byte llr[LDPC_N],
    input int cap,
    input int max_layers,
    output byte unsigned decision[LDPC_N],
    output byte ext[LDPC_N],
    output int info[4]
  );

  typedef struct {
    int    kind;
    real   snr_db;
    int    burst;
    int    cap;
    bit    write_ext;
    int    stop_after;
    bit    stop_in_output;
    string name;
  } job_spec_t;

  logic clk = 1'b0;
  logic rst_n;
  int   seed;
  bit   use_model;
  int   jobs_checked = 0;
  int   errors = 0;
  int   cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  crz_cfg_if cfg (.clk(clk));
  crz_dec_job_if job (.clk(clk));
  crz_llr_rd_if #(.Z(Z)) llr_rd (.clk(clk));
  crz_col_wr_if #(
      .W(1),
      .Z(Z)
  ) hd (
      .clk(clk)
  );
  crz_col_wr_if #(
      .W(LLR_W),
      .Z(Z)
  ) ext (
      .clk(clk)
  );

  crz_ldpc_decoder #(
      .Z(Z)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .job   (job),
      .llr_rd(llr_rd),
      .hd    (hd),
      .ext   (ext)
  );

  // Channel LLR buffer with its two-clock read latency
  logic signed [LLR_W-1:0] llr_mem[LLR_SLOTS][LDPC_COLS][Z];
  logic [Z-1:0][LLR_W-1:0] llr_stage;

  always @(posedge clk) begin
    if (llr_rd.en) begin
      for (int i = 0; i < Z; i++) llr_stage[i] <= llr_mem[llr_rd.slot][llr_rd.col][i];
    end
    llr_rd.data <= llr_stage;
  end

  // Expected results per LLR slot
  bit expect_hd[LLR_SLOTS][N];
  byte expect_ext[LLR_SLOTS][N];
  bit expect_code[LLR_SLOTS][N];
  int expect_iters[LLR_SLOTS];
  int expect_ok[LLR_SLOTS];
  int expect_corrected[LLR_SLOTS];
  int expect_stop[LLR_SLOTS];
  job_spec_t slot_spec[LLR_SLOTS];
  int slot_word[LLR_SLOTS];
  int words_prepared = 0;

  // Captured outputs
  bit got_hd[N];
  byte got_ext[N];
  int hd_columns;
  int ext_columns;
  int first_hd_cycle;
  int last_done_cycle;

  // Read a few signals inside the decoder, which a netlist build (CRZ_GLS_NETLIST) does not keep
  logic probe_halt;
  int probe_state;
  int probe_issued;
  int probe_final;
  int probe_written;

`ifndef CRZ_GLS_NETLIST
  localparam bit PROBES = 1'b1;
  assign probe_halt = dut.halt;
  assign probe_state = int'(dut.state);
  assign probe_issued = int'(dut.u_issue.issue_count);
  assign probe_final = int'(dut.final_count);
  assign probe_written = int'(dut.wb_started);
`else
  localparam bit PROBES = 1'b0;
  assign probe_halt = 1'b0;
  assign probe_state = -1;
  assign probe_issued = -1;
  assign probe_final = -1;
  assign probe_written = -1;
`endif

  // Note when the last layer of a job has been written, for the schedule figures
  int   last_layer_cycle;
  logic halt_seen = 1'b0;

  always @(posedge clk) begin
    if (probe_halt && !halt_seen) last_layer_cycle <= cycle;
    halt_seen <= probe_halt;
  end

  always @(posedge clk) begin
    if (hd.valid) begin
      if (hd_columns == 0) first_hd_cycle <= cycle;
      for (int i = 0; i < Z; i++) got_hd[int'(hd.col)*Z+i] = hd.data[i];
      hd_columns <= hd_columns + 1;
    end
    if (ext.valid) begin
      for (int i = 0; i < Z; i++) got_ext[int'(ext.col)*Z+i] = byte'($signed(ext.data[i]));
      ext_columns <= ext_columns + 1;
    end
  end

  // Load a job into an LLR slot and compute its expected result
  task automatic prepare(input int slot, input job_spec_t spec);
    int weight;

    // Give every job its own word, and remember it for a later reference run
    slot_word[slot] = seed * 31 + words_prepared;
    words_prepared++;
    weight = tb_ldpc_prepare(slot_word[slot], spec.kind, spec.snr_db, spec.burst);
    if (weight != 0) begin
      $display("ERROR: encoder produced a word with syndrome weight %0d", weight);
      errors++;
    end
    for (int c = 0; c < LDPC_COLS; c++) begin
      for (int i = 0; i < Z; i++) llr_mem[slot][c][i] = LLR_W'(tb_ldpc_llr(c * Z + i));
    end
    for (int j = 0; j < N; j++) expect_code[slot][j] = tb_ldpc_code_bit(j) != 0;
    slot_spec[slot] = spec;
    if (spec.stop_after < 0) begin
      tb_ldpc_reference(spec.cap, 0);
      for (int j = 0; j < N; j++) begin
        expect_hd[slot][j]  = tb_ldpc_ref_hd(j) != 0;
        expect_ext[slot][j] = byte'(tb_ldpc_ref_ext(j));
      end
      expect_iters[slot] = tb_ldpc_ref_iters();
      expect_ok[slot] = tb_ldpc_ref_ok();
      expect_corrected[slot] = tb_ldpc_ref_corrected();
      if (tb_ldpc_ref_syndrome_zero() != expect_ok[slot]) begin
        $display("ERROR: reference early stop disagrees with the independent syndrome");
        errors++;
      end
    end
  endtask

  // Compare one finished job with the project's bit-exact model
  task automatic compare_model(input int slot, input crz_dec_done_t done, input int max_layers);
    byte llr[LDPC_N];
    byte unsigned decision[LDPC_N];
    byte ext_model[LDPC_N];
    int info[4];
    int mismatches;
    int ext_mismatches;
    for (int c = 0; c < LDPC_COLS; c++) begin
      for (int i = 0; i < Z; i++) llr[c*Z+i] = byte'(llr_mem[slot][c][i]);
    end
    void'(crz_ldpc_decode_dpi(llr, slot_spec[slot].cap, max_layers, decision, ext_model, info));
    mismatches = 0;
    ext_mismatches = 0;
    for (int j = 0; j < int'(LDPC_INFO_COLS) * Z; j++) begin
      if (got_hd[j] != (decision[j] != 0)) mismatches++;
    end
    if (slot_spec[slot].write_ext) begin
      for (int j = 0; j < N; j++) if (got_ext[j] != ext_model[j]) ext_mismatches++;
    end
    $display("    model: iterations %0d, syndrome_ok %0d, corrected %0d, layers %0d", info[0],
             info[1], info[2], info[3]);
    if (mismatches != 0 || ext_mismatches != 0 || int'(done.iters) != info[0]
        || int'(done.syndrome_ok) != info[1] || int'(done.corrected_bits) != info[2]) begin
      $display("ERROR: %s: differs from the model (%0d decisions, %0d extrinsic values)",
               slot_spec[slot].name, mismatches, ext_mismatches);
      errors++;
    end
  endtask

  // Compare one finished job with the reference
  task automatic compare(input int slot, input crz_dec_done_t done, input int clocks);
    int mismatches;
    int ext_mismatches;
    int code_mismatches;
    job_spec_t spec;
    spec = slot_spec[slot];
    jobs_checked++;
    mismatches = 0;
    ext_mismatches = 0;
    code_mismatches = 0;
    if (spec.stop_after >= 0) begin
      int matched;
      matched = 0;

      // Another job may have been prepared since, so restore this job's word first
      void'(tb_ldpc_prepare(slot_word[slot], spec.kind, spec.snr_db, spec.burst));

      // Find the layer count that the stop left, within the reported iteration
      for (
          int layers = (int'(done.iters) - 1) * LDPC_ROWS + 1;
          layers <= int'(done.iters) * LDPC_ROWS && matched == 0;
          layers++
      ) begin
        if (layers < 1) continue;
        tb_ldpc_reference(spec.cap, layers);
        if (tb_ldpc_ref_layers() != layers) continue;
        mismatches = 0;
        for (int j = 0; j < int'(LDPC_INFO_COLS) * Z; j++) begin
          if (got_hd[j] != (tb_ldpc_ref_hd(j) != 0)) mismatches++;
        end
        if (mismatches == 0 && int'(done.corrected_bits) == tb_ldpc_ref_corrected()
            && int'(done.syndrome_ok) == tb_ldpc_ref_syndrome_zero()) begin
          matched = layers;
        end
      end
      if (int'(done.iters) == 0) matched = -1;
      if (matched == 0) begin
        $display("ERROR: %s stopped job matches no layer count in iteration %0d", spec.name,
                 done.iters);
        errors++;
      end
      $display("  %s: stopped after %0d iterations (layers %0d), syndrome_ok %0d, %0d clocks",
               spec.name, done.iters, matched, done.syndrome_ok, clocks);
      if (use_model && matched != 0) compare_model(slot, done, matched < 0 ? 0 : matched);
      return;
    end
    for (int j = 0; j < int'(LDPC_INFO_COLS) * Z; j++) begin
      if (got_hd[j] != expect_hd[slot][j]) mismatches++;
      if (got_hd[j] != expect_code[slot][j]) code_mismatches++;
    end
    if (spec.write_ext) begin
      for (int j = 0; j < N; j++) if (got_ext[j] != expect_ext[slot][j]) ext_mismatches++;
    end
    $display(
        "  %s: iterations %0d (ref %0d), syndrome_ok %0d (ref %0d), corrected %0d (ref %0d), %0d clocks",
        spec.name, done.iters, expect_iters[slot], done.syndrome_ok, expect_ok[slot],
        done.corrected_bits, expect_corrected[slot], clocks);
    if (mismatches != 0 || ext_mismatches != 0) begin
      $display("ERROR: %s: %0d decision and %0d extrinsic mismatches", spec.name, mismatches,
               ext_mismatches);
      errors++;
    end
    if (int'(done.iters) != expect_iters[slot] || int'(done.syndrome_ok) != expect_ok[slot]
        || int'(done.corrected_bits) != expect_corrected[slot]) begin
      $display("ERROR: %s: result fields differ from the reference", spec.name);
      errors++;
    end
    if (use_model) compare_model(slot, done, -1);
    // A reduced code can have codewords a few bits apart, so there the decoder may settle on
    // another codeword. Its decisions are still held to both references above.
    if (done.syndrome_ok && code_mismatches != 0 && Z == LDPC_Z) begin
      $display("ERROR: %s: syndrome_ok with %0d bits differing from the sent codeword", spec.name,
               code_mismatches);
      errors++;
    end else if (done.syndrome_ok && code_mismatches != 0) begin
      $display("  %s: decoded to another codeword of the reduced code, %0d bits from the sent one",
               spec.name, code_mismatches);
    end
    if (done.llr_slot != 2'(slot)) begin
      $display("ERROR: %s: done.llr_slot %0d, expected %0d", spec.name, done.llr_slot, slot);
      errors++;
    end
    if (hd_columns != int'(LDPC_INFO_COLS) || ext_columns != (spec.write_ext ? int'(LDPC_COLS) : 0)) begin
      $display("ERROR: %s: %0d decision and %0d extrinsic columns written", spec.name, hd_columns,
               ext_columns);
      errors++;
    end
  endtask

  function automatic crz_dec_job_t make_job(input int slot, input job_spec_t spec);
    crz_dec_job_t request;
    request = '0;
    request.seq = SEQ_W'(slot);
    request.llr_slot = 2'(slot);
    request.out_slot = slot[0];
    request.ap_slot = slot[0];
    request.write_ext = spec.write_ext;
    request.cap = ITER_W'(spec.cap);
    return request;
  endfunction

  // Hand a job to the decoder
  task automatic submit(input int slot, input job_spec_t spec);
    @(negedge clk);
    job.req <= make_job(slot, spec);
    job.req_valid <= 1'b1;
    while (!job.req_ready) @(negedge clk);
    @(negedge clk);
    job.req_valid <= 1'b0;
  endtask

  // Run one job to completion and check it
  task automatic run_job(input int slot, input job_spec_t spec, output int clocks);
    int start;
    crz_dec_done_t done;
    int stop_cycle;
    int bound;
    prepare(slot, spec);
    hd_columns  = 0;
    ext_columns = 0;
    submit(slot, spec);
    start = cycle;
    stop_cycle = -1;
    while (!job.done_valid) begin
      if (spec.stop_after >= 0 && cycle - start >= spec.stop_after && stop_cycle < 0) begin
        job.stop <= 1'b1;
        job.stop_slots <= LLR_SLOTS'(1) << slot;
        stop_cycle = cycle;
      end
      @(negedge clk);
    end
    done = job.done;
    clocks = cycle - start;
    last_done_cycle = cycle;
    job.stop <= 1'b0;
    job.stop_slots <= '0;
    @(negedge clk);
    if (stop_cycle >= 0) begin
      $display("  stop at clock %0d, first decision column %0d clocks later", stop_cycle - start,
               first_hd_cycle - stop_cycle);
      // Allow for the rest of the load when the stop lands in it
      bound = int'(STOP_BOUND);
      if (spec.stop_after < LOAD_CLOCKS) bound += LOAD_CLOCKS - spec.stop_after;
      if (first_hd_cycle - stop_cycle > bound) begin
        $display("ERROR: results started %0d clocks after stop, bound %0d",
                 first_hd_cycle - stop_cycle, bound);
        errors++;
      end
    end
    compare(slot, done, clocks);
  endtask

  function automatic job_spec_t spec_of(input int kind, input real snr_db, input int burst,
                                        input int cap, input bit write_ext, input int stop_after,
                                        input string name);
    job_spec_t spec;
    spec.kind = kind;
    spec.snr_db = snr_db;
    spec.burst = burst;
    spec.cap = cap;
    spec.write_ext = write_ext;
    spec.stop_after = stop_after;
    spec.stop_in_output = 1'b0;
    spec.name = name;
    return spec;
  endfunction

  task automatic reset_all();
    rst_n <= 1'b0;
    cfg.chan_rst <= 1'b0;
    job.req_valid <= 1'b0;
    job.stop <= 1'b0;
    job.stop_slots <= '0;
    job.req <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Decoding scenarios against the reference
  task automatic decode_scenarios();
    int clocks;
    int burst;
    burst = SHORTEN + int'($urandom_range(0, int'(LDPC_INFO_COLS) * Z - SHORTEN - 128));
    run_job(0, spec_of(0, 0.0, 0, 10, 1'b0, -1, "noiseless"), clocks);
    run_job(1, spec_of(1, 5.0, 0, 20, 1'b0, -1, "awgn 5.0 dB"), clocks);
    run_job(2, spec_of(1, 4.2, 0, 20, 1'b1, -1, "awgn 4.2 dB, extrinsic"), clocks);
    run_job(0, spec_of(2, 4.5, burst, 20, 1'b0, -1, $sformatf("awgn 4.5 dB, erased at %0d", burst)),
            clocks);
    run_job(1, spec_of(1, 3.0, 0, 4, 1'b1, -1, "awgn 3.0 dB, cap 4"), clocks);
    run_job(2, spec_of(3, 0.0, 0, 2, 1'b0, -1, "random LLRs, cap 2"), clocks);
  endtask

  // Back-to-back jobs, the next one handed over during write-out
  task automatic back_to_back();
    job_spec_t specs[3];
    int submitted;
    int finished;
    int start;
    bit presenting;
    bit taken;
    specs[0] = spec_of(1, 5.0, 0, 20, 1'b1, -1, "back-to-back 0");
    specs[1] = spec_of(1, 4.5, 0, 20, 1'b0, -1, "back-to-back 1");
    specs[2] = spec_of(0, 0.0, 0, 20, 1'b1, -1, "back-to-back 2");
    for (int s = 0; s < 3; s++) prepare(s, specs[s]);
    hd_columns = 0;
    ext_columns = 0;
    submitted = 0;
    finished = 0;
    presenting = 1'b0;
    taken = 1'b0;
    start = cycle;
    while (finished < 3) begin
      @(negedge clk);
      if (taken) begin
        taken = 1'b0;
        presenting = 1'b0;
        submitted++;
        job.req_valid <= 1'b0;
      end
      if (!presenting && submitted < 3) begin
        job.req <= make_job(submitted, specs[submitted]);
        job.req_valid <= 1'b1;
        presenting = 1'b1;
      end
      if (presenting && job.req_ready) begin
        $display("  job %0d taken at clock %0d", submitted, cycle - start);
        taken = 1'b1;
      end
      if (job.done_valid) begin
        compare(finished, job.done, cycle - start);
        finished++;
        hd_columns  = 0;
        ext_columns = 0;
      end
    end
  endtask

  // Hand over a list of jobs as fast as the decoder takes them, and drive each job's stop line
  // as the sector manager does. A job with stop_after >= 0 asks for a stop from that clock of
  // the run on. A job with stop_in_output asks for one from its own first decision column,
  // which the decoder must ignore; it is found by its output slot, so the other job held must
  // use the other output slot.
  task automatic run_stream(input job_spec_t specs[$], output int done_at[$]);
    int count;
    int submitted;
    int finished;
    int start;
    int outstanding[$];
    bit presenting;
    bit taken;
    bit writing[LLR_SLOTS];
    logic [LLR_SLOTS-1:0] stops;
    count = specs.size();
    submitted = 0;
    finished = 0;
    presenting = 1'b0;
    taken = 1'b0;
    done_at.delete();
    hd_columns = 0;
    ext_columns = 0;
    start = cycle;
    while (finished < count) begin
      @(negedge clk);
      if (taken) begin
        taken = 1'b0;
        presenting = 1'b0;
        outstanding.push_back(submitted);
        writing[submitted%LLR_SLOTS] = 1'b0;
        submitted++;
        job.req_valid <= 1'b0;
      end
      if (!presenting && submitted < count) begin
        prepare(submitted % LLR_SLOTS, specs[submitted]);
        job.req <= make_job(submitted % LLR_SLOTS, specs[submitted]);
        job.req_valid <= 1'b1;
        presenting = 1'b1;
      end
      if (presenting && job.req_ready) begin
        $display("  %s taken at clock %0d", specs[submitted].name, cycle - start);
        taken = 1'b1;
      end

      // Drive the stop line of every job held
      stops = '0;
      foreach (outstanding[k]) begin
        int slot;
        job_spec_t spec;
        slot = outstanding[k] % LLR_SLOTS;
        spec = specs[outstanding[k]];
        if (hd.valid && hd.slot == make_job(slot, spec).out_slot) writing[slot] = 1'b1;
        stops[slot] = (spec.stop_after >= 0 && cycle - start >= spec.stop_after)
            || (spec.stop_in_output && writing[slot]);
      end
      job.stop_slots <= stops;
      job.stop <= |stops;

      if (job.done_valid) begin
        int index;
        index = -1;
        foreach (outstanding[k])
        if (outstanding[k] % LLR_SLOTS == int'(job.done.llr_slot)) index = k;
        if (index < 0) begin
          $display("ERROR: done_valid for LLR slot %0d, which holds no job", job.done.llr_slot);
          errors++;
        end else begin
          compare(int'(job.done.llr_slot), job.done, cycle - start);
          done_at.push_back(outstanding[index]);
          done_at.push_back(cycle - start);
          outstanding.delete(index);
        end
        finished++;
        hd_columns  = 0;
        ext_columns = 0;
      end
    end
    job.stop <= 1'b0;
    job.stop_slots <= '0;
    @(negedge clk);
  endtask

  // Clock of the done_valid of job k of the last run
  function automatic int done_clock(input int done_at[$], input int k);
    for (int i = 0; i + 1 < done_at.size(); i += 2) if (done_at[i] == k) return done_at[i+1];
    return -1;
  endfunction

  // Overlapped jobs: throughput, and stop with a second job held
  task automatic overlap_scenarios();
    job_spec_t specs[$];
    int done_at[$];
    int worst;
    int gap;
    int mixed[4] = '{3, 5, 2, 4};

    // Jobs that never converge, handed over back to back
    $display("  back-to-back jobs with a cap of 4");
    for (int k = 0; k < 5; k++) begin
      specs.push_back(spec_of(3, 0.0, 0, 4, k % 2 == 1, -1, $sformatf("cap 4 job %0d", k)));
    end
    run_stream(specs, done_at);
    worst = 0;
    for (int k = 1; k < 5; k++) begin
      gap = done_clock(done_at, k) - done_clock(done_at, k - 1);
      $display("  done_valid %0d follows the one before by %0d clocks", k, gap);
      if (gap > worst) worst = gap;
    end
    $display("  back-to-back job with a cap of 4: %0d clocks, %0d over its iterations", worst,
             worst - 4 * ITERATION_CLOCKS);
    if (worst > 4 * ITERATION_CLOCKS + SWITCH_CLOCKS) begin
      $display("ERROR: back-to-back jobs %0d clocks apart, %0d allowed", worst,
               4 * ITERATION_CLOCKS + SWITCH_CLOCKS);
      errors++;
    end

    // Mixed caps, each job costing its own iterations
    specs.delete();
    for (int k = 0; k < 4; k++) begin
      specs.push_back(spec_of(3, 0.0, 0, mixed[k], 1'b0, -1, $sformatf("cap %0d job", mixed[k])));
    end
    run_stream(specs, done_at);
    for (int k = 1; k < 4; k++) begin
      gap = done_clock(done_at, k) - done_clock(done_at, k - 1);
      if (gap > mixed[k] * ITERATION_CLOCKS + SWITCH_CLOCKS) begin
        $display("ERROR: cap %0d job %0d clocks after the one before, %0d allowed", mixed[k], gap,
                 mixed[k] * ITERATION_CLOCKS + SWITCH_CLOCKS);
        errors++;
      end
    end

    // Converging and failing words mixed, with extrinsic output
    specs.delete();
    specs.push_back(spec_of(1, 4.5, 0, 20, 1'b1, -1, "overlap 4.5 dB"));
    specs.push_back(spec_of(1, 3.0, 0, 3, 1'b1, -1, "overlap 3.0 dB, cap 3"));
    specs.push_back(spec_of(0, 0.0, 0, 20, 1'b0, -1, "overlap noiseless"));
    specs.push_back(spec_of(1, 5.0, 0, 20, 1'b1, -1, "overlap 5.0 dB"));
    run_stream(specs, done_at);

    // Stop the older job while the younger one is loaded, so the load is abandoned and redone
    specs.delete();
    specs.push_back(spec_of(3, 0.0, 0, 40, 1'b1, 215, "stopped during the next load"));
    specs.push_back(spec_of(1, 4.5, 0, 20, 1'b1, -1, "reloaded after the stop"));
    run_stream(specs, done_at);

    // A stop that comes during the job's own write-out is ignored
    specs.delete();
    specs.push_back(spec_of(1, 5.0, 0, 20, 1'b1, -1, "stop ignored in write-out"));
    specs[0].stop_in_output = 1'b1;
    specs.push_back(spec_of(1, 4.5, 0, 20, 1'b0, -1, "decoded after the ignored stop"));
    run_stream(specs, done_at);

    // Stop the older job while the younger one waits, then stop the younger one while it
    // iterates during the older one's write-out
    specs.delete();
    specs.push_back(spec_of(3, 0.0, 0, 40, 1'b0, 600, "stopped with a job waiting"));
    specs.push_back(spec_of(3, 0.0, 0, 40, 1'b1, 700, "stopped during the older write-out"));
    run_stream(specs, done_at);
    gap = done_clock(done_at, 1) - 700;
    $display("  stop to done_valid with the other job in write-out: %0d clocks", gap);
    if (gap > STOP_DONE_BOUND + int'(LDPC_COLS) + 7) begin
      $display("ERROR: stop to done_valid %0d clocks behind a write-out", gap);
      errors++;
    end

    // Stop the younger one while it waits, so it ends first with no layer run
    specs.delete();
    specs.push_back(spec_of(3, 0.0, 0, 6, 1'b0, -1, "iterating past a stopped job"));
    specs.push_back(spec_of(1, 4.5, 0, 20, 1'b1, 400, "stopped while waiting"));
    run_stream(specs, done_at);
    if (!(done_clock(done_at, 1) < done_clock(done_at, 0))) begin
      $display("ERROR: the job stopped while waiting did not end first");
      errors++;
    end

    // Stop both jobs while the younger one is loaded, so it runs no layer
    specs.delete();
    specs.push_back(spec_of(3, 0.0, 0, 40, 1'b1, 215, "stopped during the next load"));
    specs.push_back(spec_of(1, 4.5, 0, 20, 1'b1, 0, "stopped while loading"));
    run_stream(specs, done_at);
    gap = done_clock(done_at, 1) - done_clock(done_at, 0);
    if (gap > int'(LDPC_COLS) + LOAD_CLOCKS + 20) begin
      $display("ERROR: job stopped in its load done %0d clocks after the older one", gap);
      errors++;
    end
  endtask

  // Caps, stop, throughput and channel reset
  task automatic control_scenarios();
    int clocks_9;
    int clocks_10;
    int clocks;
    run_job(0, spec_of(3, 0.0, 0, 9, 1'b0, -1, "random LLRs, cap 9"), clocks_9);
    run_job(1, spec_of(3, 0.0, 0, 10, 1'b0, -1, "random LLRs, cap 10"), clocks_10);
    $display("  one iteration takes %0d clocks, a 9-iteration job %0d clocks (sector %0d)",
             clocks_10 - clocks_9, clocks_9, SECTOR_CLOCKS);
    if (PROBES) begin
      $display("  the last layer of the cap 10 job was written %0d clocks before done_valid",
               last_done_cycle - last_layer_cycle);
    end
    $display(
        "  iterations per sector time: %0.2f",
        real'(SECTOR_CLOCKS - (clocks_9 - 9 * (clocks_10 - clocks_9))) / real'(clocks_10 - clocks_9));
    if (clocks_9 > int'(SECTOR_CLOCKS)) begin
      $display("ERROR: 9 iterations do not fit in a sector time");
      errors++;
    end
    run_job(2, spec_of(3, 0.0, 0, 40, 1'b0, 1500, "stop during iterations"), clocks);
    run_job(0, spec_of(3, 0.0, 0, 40, 1'b1, 60, "stop during load"), clocks);
    run_job(1, spec_of(1, 3.0, 0, 63, 1'b0, 2345, "stop at 3.0 dB"), clocks);

    // Reset the channel with two jobs held, then decode normally
    prepare(2, spec_of(3, 0.0, 0, 30, 1'b0, -1, "abandoned"));
    submit(2, slot_spec[2]);
    prepare(0, spec_of(3, 0.0, 0, 30, 1'b1, -1, "abandoned while held"));
    submit(0, slot_spec[0]);
    repeat (700) @(posedge clk);
    cfg.chan_rst <= 1'b1;
    @(negedge clk);
    if (job.req_ready) begin
      $display("ERROR: req_ready during channel reset");
      errors++;
    end
    repeat (CHAN_RESET_CLOCKS - 1) @(posedge clk);
    cfg.chan_rst <= 1'b0;
    run_job(2, spec_of(1, 5.0, 0, 20, 1'b1, -1, "after channel reset"), clocks);

    // Reset the block in the middle of a job, then hand over a job in the first clock after it
    prepare(0, spec_of(3, 0.0, 0, 30, 1'b1, -1, "abandoned by reset"));
    submit(0, slot_spec[0]);
    repeat (1200) @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    if (job.req_ready) begin
      $display("ERROR: req_ready during reset");
      errors++;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_job(1, spec_of(1, 4.5, 0, 20, 1'b1, -1, "first clock after reset"), clocks);
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "decode";
    use_model = $test$plusargs("model");
    void'($urandom(seed));
    $display("crz_ldpc_decoder_tb: scenario %s, seed %0d, Z %0d", scenario, seed, Z);

    // Select the same code in both references
    if (tb_ldpc_set_z(
            int'(Z)
        ) != 0 || crz_model_ldpc_set_z(
            int'(Z)
        ) != 0 || tb_ldpc_shorten() != SHORTEN) begin
      $display("TEST FAILED: the references refuse Z %0d", Z);
      $finish;
    end
    reset_all();
    if (scenario == "decode" || scenario == "all") begin
      decode_scenarios();
      back_to_back();
    end
    if (scenario == "overlap" || scenario == "all") overlap_scenarios();
    if (scenario == "control" || scenario == "all") control_scenarios();
    if (jobs_checked == 0) begin
      $display("ERROR: scenario %s ran no job", scenario);
      errors++;
    end
    repeat (20) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Report a job that never finishes
  int busy_clocks = 0;

  always @(posedge clk) begin
    if (job.done_valid) busy_clocks <= 0;
    else busy_clocks <= busy_clocks + 1;
    if (busy_clocks == JOB_TIMEOUT) begin
      $display(
          "TEST FAILED: no result after %0d clocks, engine %0d, issued %0d, final %0d, written %0d, halt %0d",
          JOB_TIMEOUT, probe_state, probe_issued, probe_final, probe_written, probe_halt);
      $finish;
    end
  end

  initial begin
    #40_000_000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
