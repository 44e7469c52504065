// LDPC decoder job pipeline

module crz_ldpc_jobs
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
           crz_dec_job_if.dec                                job,
           crz_llr_rd_if.req                                 llr_rd,
           crz_col_wr_if.src                                 hd,
           crz_col_wr_if.src                                 ext,
    input  logic                                             engine_idle,
    output logic                                             engine_start,
    output logic                                             engine_buffer,
    output logic              [LAYER_COUNT_W-1:0]            engine_layer_limit,
    output logic                                             engine_stop,
    input  logic                                             engine_done,
    input  logic              [       ITER_W-1:0]            engine_iters,
    input  logic                                             engine_syndrome_ok,
    output logic                                             load_en,
    output logic                                             load_buffer,
    output logic              [   LDPC_COL_W-1:0]            load_col,
    output logic              [            Z-1:0][APP_W-1:0] load_data,
    output logic                                             out_en,
    output logic                                             out_buffer,
    output logic              [   LDPC_COL_W-1:0]            out_col,
    output logic                                             writing_out,
    input  logic              [            Z-1:0][APP_W-1:0] out_data
);

  typedef enum logic [2:0] {
    JOB_FREE,
    JOB_LOAD,
    JOB_WAIT,
    JOB_ITER,
    JOB_HOLD,
    JOB_OUT
  } crz_job_phase_e;

  localparam int unsigned ENTRIES = APP_BUFFERS;
  localparam int unsigned SHORTEN = shorten_bits(Z);

  // Jobs held, one per APP buffer
  crz_job_phase_e                                      phase             [ENTRIES];
  logic           [               1:0]                 entry_llr_slot    [ENTRIES];
  logic                                                entry_out_slot    [ENTRIES];
  logic                                                entry_ap_slot     [ENTRIES];
  logic                                                entry_write_ext   [ENTRIES];
  logic           [ LAYER_COUNT_W-1:0]                 entry_limit       [ENTRIES];
  logic                                                entry_stop        [ENTRIES];
  logic           [        ITER_W-1:0]                 entry_iters       [ENTRIES];
  logic                                                entry_ok          [ENTRIES];
  logic                                                head;
  logic                                                take;
  logic                                                take_buffer;
  logic                                                engine_entry;
  logic                                                start_entry;

  // Column sweep for loads and write-outs
  logic                                                sweep_busy;
  logic                                                sweep_entry;
  logic                                                sweep_out;
  logic           [    LDPC_COL_W-1:0]                 sweep_col;
  logic                                                sweep_issued;
  logic                                                sweep_issuing;
  logic                                                sweep_start;
  logic                                                sweep_start_entry;
  logic                                                sweep_start_out;
  logic           [       ENTRIES-1:0]                 out_request;
  logic           [       ENTRIES-1:0]                 load_request;
  logic           [       ENTRIES-1:0]                 start_allowed;
  logic           [       ENTRIES-1:0]                 skip_request;
  logic                                                load_finish;
  logic                                                out_finish;

  logic           [LLR_RD_LATENCY-1:0]                 load_valid_pipe;
  logic           [LLR_RD_LATENCY-1:0][LDPC_COL_W-1:0] load_col_pipe;
  logic           [LLR_RD_LATENCY-1:0]                 load_last_pipe;
  logic           [LLR_RD_LATENCY-1:0]                 out_valid_pipe;
  logic           [LLR_RD_LATENCY-1:0]                 out_last_pipe;
  logic           [LLR_RD_LATENCY-1:0][LDPC_COL_W-1:0] out_col_pipe;
  logic           [             Z-1:0][     APP_W-1:0] out_app;
  logic                                                count_valid;
  logic           [              15:0]                 corrected;
  logic           [    LDPC_COL_W-1:0]                 written_col;

  function automatic logic active(input crz_job_phase_e value);
    return value == JOB_LOAD || value == JOB_WAIT || value == JOB_ITER;
  endfunction

  // Take a job into a free buffer
  assign job.req_ready = rst_n && (phase[0] == JOB_FREE || phase[1] == JOB_FREE);
  assign take = job.req_valid && job.req_ready;
  assign take_buffer = phase[0] != JOB_FREE;

  always_ff @(posedge clk) begin
    if (take) begin
      entry_llr_slot[take_buffer] <= job.req.llr_slot;
      entry_out_slot[take_buffer] <= job.req.out_slot;
      entry_ap_slot[take_buffer] <= job.req.ap_slot;
      entry_write_ext[take_buffer] <= job.req.write_ext;
      entry_limit[take_buffer] <= LAYER_COUNT_W'(LDPC_LAYERS) *
          LAYER_COUNT_W'((job.req.cap == '0) ? ITER_W'(1) : job.req.cap);
    end
  end

  // Keep the older job at the head; a job stopped before its iterations can end first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= 1'b0;
    end else if (take && phase[0] == JOB_FREE && phase[1] == JOB_FREE) begin
      head <= take_buffer;
    end else if (job.done_valid && sweep_entry == head) begin
      head <= !head;
    end
  end

  // Take each job's own stop line until its iterations end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_stop[0] <= 1'b0;
      entry_stop[1] <= 1'b0;
    end else begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        if (job.stop_slots[entry_llr_slot[e]] && active(phase[e])) entry_stop[e] <= 1'b1;
      end
      if (take) entry_stop[take_buffer] <= 1'b0;
    end
  end

  // Start the layer pipeline on jobs in the order they were taken
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic first_in_order;
    assign first_in_order = (head == 1'(e)) || !active(phase[!1'(e)]);
    assign start_allowed[e] = phase[e] == JOB_WAIT && !entry_stop[e] && first_in_order;
    assign skip_request[e] = phase[e] == JOB_WAIT && entry_stop[e];
    assign out_request[e] = phase[e] == JOB_HOLD;
    assign load_request[e] = phase[e] == JOB_LOAD
        && !(sweep_busy && !sweep_out && sweep_entry == 1'(e));
  end

  assign engine_start = engine_idle && (|start_allowed);
  assign start_entry  = !start_allowed[0];

  always_ff @(posedge clk) begin
    if (engine_start) engine_entry <= start_entry;
  end

  assign engine_buffer = engine_entry;
  assign engine_layer_limit = entry_limit[engine_entry];
  assign engine_stop = entry_stop[engine_entry];

  // Serve write-outs before loads, and abandon a load for a write-out
  always_comb begin
    sweep_start_out   = 1'b0;
    sweep_start_entry = head;
    if (out_request[head]) begin
      sweep_start_out = 1'b1;
    end else if (out_request[!head]) begin
      sweep_start_out   = 1'b1;
      sweep_start_entry = !head;
    end else if (!load_request[head]) begin
      sweep_start_entry = !head;
    end
  end

  assign sweep_start = (|out_request) ? (!sweep_busy || (!sweep_out && !load_finish))
      : ((|load_request) && !sweep_busy);

  assign sweep_issuing = sweep_busy && !sweep_issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy <= 1'b0;
      sweep_entry <= 1'b0;
      sweep_out <= 1'b0;
      sweep_col <= '0;
      sweep_issued <= 1'b0;
    end else if (sweep_start) begin
      sweep_busy <= 1'b1;
      sweep_entry <= sweep_start_entry;
      sweep_out <= sweep_start_out;
      sweep_col <= '0;
      sweep_issued <= 1'b0;
    end else begin
      if (sweep_issuing) begin
        if (sweep_col == LDPC_COL_W'(LDPC_COLS - 1)) sweep_issued <= 1'b1;
        else sweep_col <= sweep_col + 1'b1;
      end
      if (load_finish || out_finish) sweep_busy <= 1'b0;
    end
  end

  assign llr_rd.en   = sweep_issuing;
  assign llr_rd.slot = entry_llr_slot[sweep_entry];
  assign llr_rd.col  = sweep_col;

  // Follow the LLR read latency; a new sweep drops the reads of an abandoned load
  always_ff @(posedge clk) begin
    if (!rst_n || sweep_start) begin
      load_valid_pipe <= '0;
      out_valid_pipe  <= '0;
    end else begin
      load_valid_pipe <= {load_valid_pipe[LLR_RD_LATENCY-2:0], sweep_issuing && !sweep_out};
      out_valid_pipe  <= {out_valid_pipe[LLR_RD_LATENCY-2:0], sweep_issuing && sweep_out};
    end
  end

  always_ff @(posedge clk) begin
    load_col_pipe <= {load_col_pipe[LLR_RD_LATENCY-2:0], sweep_col};
    load_last_pipe <= {load_last_pipe[LLR_RD_LATENCY-2:0], sweep_col == LDPC_COL_W'(LDPC_COLS - 1)};
    out_col_pipe <= {out_col_pipe[LLR_RD_LATENCY-2:0], sweep_col};
    out_last_pipe <= {out_last_pipe[LLR_RD_LATENCY-2:0], sweep_col == LDPC_COL_W'(LDPC_COLS - 1)};
    out_app <= out_data;
  end

  assign load_finish = load_valid_pipe[LLR_RD_LATENCY-1] && load_last_pipe[LLR_RD_LATENCY-1];
  assign out_finish  = count_valid;

  // Sign-extend channel LLRs, with the shortened bits fixed at zero
  for (genvar i = 0; i < Z; i++) begin : g_load
    logic signed [LLR_W-1:0] channel;
    assign channel = llr_rd.data[i];
    assign load_data[i] = (load_col_pipe[LLR_RD_LATENCY-1] == '0 && i < SHORTEN)
        ? APP_W'(APP_MAX) : APP_W'(channel);
  end

  assign load_en = load_valid_pipe[LLR_RD_LATENCY-1];
  assign load_buffer = sweep_entry;
  assign load_col = load_col_pipe[LLR_RD_LATENCY-1];
  assign out_en = sweep_issuing && sweep_out;
  assign out_buffer = sweep_entry;
  assign out_col = sweep_col;

  // Move each job through its phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase[0] <= JOB_FREE;
      phase[1] <= JOB_FREE;
    end else begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        case (phase[e])
          JOB_FREE: if (take && take_buffer == 1'(e)) phase[e] <= JOB_LOAD;
          JOB_LOAD: if (load_finish && sweep_entry == 1'(e)) phase[e] <= JOB_WAIT;
          JOB_WAIT: begin
            if (skip_request[e]) phase[e] <= JOB_HOLD;
            else if (engine_start && start_entry == 1'(e)) phase[e] <= JOB_ITER;
          end
          JOB_ITER: if (engine_done && engine_entry == 1'(e)) phase[e] <= JOB_HOLD;
          JOB_HOLD: begin
            if (sweep_start && sweep_start_out && sweep_start_entry == 1'(e)) phase[e] <= JOB_OUT;
          end
          JOB_OUT:  if (out_finish && sweep_entry == 1'(e)) phase[e] <= JOB_FREE;
          default:  phase[e] <= JOB_FREE;
        endcase
      end
    end
  end

  // Keep each job's result until its write-out
  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (phase[e] == JOB_WAIT && skip_request[e]) begin
        entry_iters[e] <= '0;
        entry_ok[e] <= 1'b0;
      end else if (phase[e] == JOB_ITER && engine_done && engine_entry == 1'(e)) begin
        entry_iters[e] <= engine_iters;
        entry_ok[e] <= engine_syndrome_ok;
      end
    end
  end

  // Write out decisions and extrinsic values
  crz_ldpc_output #(
      .Z(Z)
  ) u_output (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (sweep_start && sweep_start_out),
      .in_valid   (out_valid_pipe[LLR_RD_LATENCY-1]),
      .in_last    (out_last_pipe[LLR_RD_LATENCY-1]),
      .in_col     (out_col_pipe[LLR_RD_LATENCY-1]),
      .write_ext  (entry_write_ext[sweep_entry]),
      .app        (out_app),
      .llr        (llr_rd.data),
      .hd_valid   (hd.valid),
      .ext_valid  (ext.valid),
      .out_col    (written_col),
      .hd         (hd.data),
      .ext        (ext.data),
      .count_valid(count_valid),
      .corrected  (corrected)
  );

  assign hd.slot = entry_out_slot[sweep_entry];
  assign hd.col = written_col;
  assign ext.slot = entry_ap_slot[sweep_entry];
  assign ext.col = written_col;

  assign writing_out = sweep_busy && sweep_out;
  assign job.done_valid = count_valid && sweep_busy && sweep_out;
  assign job.done.llr_slot = entry_llr_slot[sweep_entry];
  assign job.done.syndrome_ok = entry_ok[sweep_entry];
  assign job.done.iters = entry_iters[sweep_entry];
  assign job.done.corrected_bits = corrected;

endmodule
