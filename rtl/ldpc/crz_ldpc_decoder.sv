// Layered min-sum LDPC decoder

module crz_ldpc_decoder
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z
) (
    input logic              clk,
    input logic              rst_n,
          crz_cfg_if.unit    cfg,
          crz_dec_job_if.dec job,
          crz_llr_rd_if.req  llr_rd,
          crz_col_wr_if.src  hd,
          crz_col_wr_if.src  ext
);

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_ITER,
    ENG_DRAIN
  } crz_engine_state_e;

  localparam int unsigned APP_WORD_W = Z * APP_W;
  localparam int unsigned QFIFO_W = APP_WORD_W + Z;
  localparam int unsigned R_STAGES = 4;
  localparam int unsigned W_STAGES = 5;
  localparam int unsigned SHORTEN = shorten_bits(Z);

  // Rotation amount, split into a low and a high stage. The low bits of a shift from the table
  // are the shift modulo Z, because Z is a power of two.
  localparam int unsigned ROTATION_W = $clog2(Z);
  localparam int unsigned LOW_LAST = ROTATION_W / 2 - 1;
  localparam int unsigned HIGH_FIRST = ROTATION_W / 2;

  crz_engine_state_e state;
  logic dp_rst_n;

  // Job pipeline handshake
  logic engine_start;
  logic engine_buffer;
  logic engine_stop;
  logic engine_done;
  logic [LAYER_COUNT_W-1:0] layer_limit;
  logic load_en;
  logic load_buffer;
  logic [LDPC_COL_W-1:0] load_col;
  logic [Z-1:0][APP_W-1:0] load_data;
  logic out_en;
  logic out_buffer;
  logic [LDPC_COL_W-1:0] out_col;
  logic [Z-1:0][APP_W-1:0] out_data;
  logic writing_out;

  // Issue side
  logic [EDGE_W-1:0] issue_edge;
  logic [IDX_W-1:0] issue_index;
  logic [LAYER_W-1:0] issue_layer;
  logic issue_parity;
  logic [LDPC_COL_W-1:0] issue_col;
  logic [LDPC_COL_W-1:0] issue_col_next;
  logic [ROTATION_W-1:0] issue_shift;
  logic issue_first;
  logic issue_last;
  logic issue_go;
  logic [QFIFO_ADDR_W:0] qfifo_count;

  // Read pipeline R1..R4
  logic [R_STAGES:1] r_valid;
  logic [R_STAGES:1][EDGE_W-1:0] r_edge;
  logic [R_STAGES:1][LAYER_W-1:0] r_layer;
  logic [3:1][IDX_W-1:0] r_index;
  logic [2:1][ROTATION_W-1:0] r_shift;
  logic [3:1] r_first;
  logic [3:1] r_last;
  logic [3:1] r_parity;
  logic [Z-1:0][APP_W-1:0] app_rdata;
  logic [Z-1:0][APP_W-1:0] rotate_half;
  logic [Z-1:0][APP_W-1:0] rotate_half_q;
  logic [Z-1:0][APP_W-1:0] app_rotated;
  logic [Z-1:0][APP_W-1:0] app_rotated_q;
  logic [Z-1:0] qsign_rdata;
  logic [Z-1:0] qsign_r2;
  logic [Z-1:0] qsign_r3;

  // Check state
  crz_ldpc_chk_t [1:0][Z-1:0] old_state;
  crz_ldpc_chk_t [Z-1:0] state_rdata;
  crz_ldpc_chk_t [2:0][Z-1:0] wb_state;
  logic [LDPC_LAYERS-1:0] layer_valid;
  logic state_fetch;
  logic state_capture;
  logic capture_parity;

  // Layer datapath outputs
  logic q_valid;
  logic [Z-1:0][APP_W-1:0] q_data;
  logic [Z-1:0] q_sign;
  logic [Z-1:0] q_hd_old;
  logic final_valid;
  crz_ldpc_chk_t [Z-1:0] final_state;
  logic [QFIFO_ADDR_W-1:0] qfifo_wptr;
  logic [QFIFO_ADDR_W-1:0] qfifo_rptr;
  logic [QFIFO_W-1:0] qfifo_rdata;
  logic [LAYER_COUNT_W-1:0] final_count;
  logic [1:0] final_slot;

  // Write-back side
  logic wb_active;
  logic wb_go;
  logic wb_start;
  logic [EDGE_W-1:0] wb_edge;
  logic [IDX_W-1:0] wb_index;
  logic [LAYER_W-1:0] wb_layer;
  logic [1:0] wb_slot;
  logic [LAYER_COUNT_W-1:0] wb_started;
  logic [LAYER_COUNT_W-1:0] wb_released;
  logic [LAYER_COUNT_W-1:0] layers_done;
  logic [ITER_W-1:0] iterations;
  logic halt;
  logic verdict;

  // Write pipeline W1..W4
  logic [W_STAGES-1:1] w_valid;
  logic [IDX_W-1:0] w_index;
  logic [W_STAGES-1:1][LAYER_W-1:0] w_layer;
  logic [3:1][LAYER_W-1:0] w_row;
  logic [W_STAGES-1:1][LDPC_COL_W-1:0] w_col;
  logic [3:1][ROTATION_W-1:0] w_shift;
  logic [3:1] w_first;
  logic [W_STAGES-1:1] w_last;
  logic [1:0] w_slot;
  logic [3:1][1:0] w_other_valid;
  logic [3:1][1:0][LAYER_W-1:0] w_other_row;
  logic [2:1][1:0][ROTATION_W-1:0] w_other_shift;
  logic [Z-1:0][APP_W-1:0] update_app;
  logic [Z-1:0] update_hd;
  logic [Z-1:0] update_flip;
  logic [Z-1:0][APP_W-1:0] w2_app;
  logic [Z-1:0] w2_hd;
  logic [Z-1:0] w2_flip;
  logic [Z-1:0][APP_W-1:0] w2_rotated;
  logic [Z-1:0][APP_W-1:0] w3_app;
  logic [Z-1:0] w3_hd;
  logic [1:0][Z-1:0] w2_other_flip;
  logic [1:0][Z-1:0] w3_other_flip;
  logic [Z-1:0][APP_W-1:0] w3_rotated;
  logic [Z-1:0][APP_W-1:0] w4_app;
  logic [Z-1:0][APP_W-1:0] w4_forced;
  logic kill_w3;
  logic all_zero;
  logic all_known;

  // APP memory
  logic app_wr_en;
  logic [LDPC_COLS-1:0] pending;
  logic [LDPC_BANKS-1:0] bank_queued;
  logic [LDPC_BANKS-1:0] write_due;
  logic [LDPC_BANKS-1:0][LDPC_COL_W-1:0] write_due_col;
  logic queues_empty;
  logic pipes_empty;

  // Refuse a lifting size whose shifts do not reduce modulo Z
  if (Z < 8 || Z > LDPC_Z || LDPC_Z % Z != 0) begin : g_bad_z
    $error("crz_ldpc_decoder: Z %0d must divide %0d and be at least 8", Z, LDPC_Z);
  end

  assign dp_rst_n = rst_n && !cfg.chan_rst;

  // Load, write out and order the jobs
  crz_ldpc_jobs #(
      .Z(Z)
  ) u_jobs (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .job               (job),
      .llr_rd            (llr_rd),
      .hd                (hd),
      .ext               (ext),
      .engine_idle       (state == ENG_IDLE),
      .engine_start      (engine_start),
      .engine_buffer     (engine_buffer),
      .engine_layer_limit(layer_limit),
      .engine_stop       (engine_stop),
      .engine_done       (engine_done),
      .engine_iters      (iterations),
      .engine_syndrome_ok(all_known && all_zero),
      .load_en           (load_en),
      .load_buffer       (load_buffer),
      .load_col          (load_col),
      .load_data         (load_data),
      .out_en            (out_en),
      .out_buffer        (out_buffer),
      .out_col           (out_col),
      .writing_out       (writing_out),
      .out_data          (out_data)
  );

  // Run the layer pipeline on one job at a time
  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      state <= ENG_IDLE;
    end else begin
      case (state)
        ENG_IDLE:  if (engine_start) state <= ENG_ITER;
        ENG_ITER: begin
          if (halt || (engine_stop && !wb_active && !wb_start)) state <= ENG_DRAIN;
        end
        ENG_DRAIN: if (pipes_empty && queues_empty) state <= ENG_IDLE;
        default:   state <= ENG_IDLE;
      endcase
    end
  end

  assign engine_done = (state == ENG_DRAIN) && pipes_empty && queues_empty;

  // Issue one circulant per clock
  crz_ldpc_issue #(
      .Z(Z)
  ) u_issue (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .restart       (engine_start),
      .iterating     (state == ENG_ITER),
      .halt          (halt),
      .stop          (engine_stop),
      .layer_limit   (layer_limit),
      .wb_released   (wb_released),
      .qfifo_count   (qfifo_count),
      .pending       (pending),
      .bank_queued   (bank_queued),
      .write_due     (write_due),
      .write_due_col (write_due_col),
      .issue_go      (issue_go),
      .issue_edge    (issue_edge),
      .issue_index   (issue_index),
      .issue_layer   (issue_layer),
      .issue_parity  (issue_parity),
      .issue_col     (issue_col),
      .issue_col_next(issue_col_next),
      .issue_shift   (issue_shift),
      .issue_first   (issue_first),
      .issue_last    (issue_last)
  );

  // Carry the edge through the read pipeline
  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      r_valid <= '0;
    end else begin
      r_valid <= {r_valid[R_STAGES-1:1], issue_go};
    end
  end

  always_ff @(posedge clk) begin
    r_edge   <= {r_edge[R_STAGES-1:1], issue_edge};
    r_layer  <= {r_layer[R_STAGES-1:1], issue_layer};
    r_index  <= {r_index[2:1], issue_index};
    r_shift  <= {r_shift[1], issue_shift};
    r_first  <= {r_first[2:1], issue_first};
    r_last   <= {r_last[2:1], issue_last};
    r_parity <= {r_parity[2:1], issue_parity};
  end

  // Rotate the APP word into check order in two steps
  crz_ldpc_rotate #(
      .Z        (Z),
      .W        (APP_W),
      .LEFT     (1'b1),
      .FIRST_BIT(0),
      .LAST_BIT (LOW_LAST)
  ) u_read_rotate_low (
      .data_in (app_rdata),
      .amount  (r_shift[1]),
      .data_out(rotate_half)
  );

  always_ff @(posedge clk) begin
    rotate_half_q <= rotate_half;
    qsign_r2 <= qsign_rdata;
  end

  crz_ldpc_rotate #(
      .Z        (Z),
      .W        (APP_W),
      .LEFT     (1'b1),
      .FIRST_BIT(HIGH_FIRST),
      .LAST_BIT (ROTATION_W - 1)
  ) u_read_rotate_high (
      .data_in (rotate_half_q),
      .amount  (r_shift[2]),
      .data_out(app_rotated)
  );

  always_ff @(posedge clk) begin
    app_rotated_q <= app_rotated;
    qsign_r3 <= qsign_r2;
  end

  // Fetch the next layer's old check state while this one starts
  assign state_fetch = r_valid[2] && r_first[2];

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      state_capture <= 1'b0;
    end else begin
      state_capture <= state_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (state_fetch) capture_parity <= !r_parity[2];
    if (state_capture) old_state[capture_parity] <= state_rdata;
  end

  // Address the state RAM a clock ahead from the stage before
  logic [LAYER_W-1:0] fetch_layer_next;
  assign fetch_layer_next = (r_layer[1] == LAYER_W'(LDPC_LAYERS - 1)) ? '0 : r_layer[1] + 1'b1;

  crz_ldpc_state_ram #(
      .WIDTH      (Z * CHK_STATE_W),
      .SLICE_WIDTH(STATE_SLICE_W)
  ) u_state_ram (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .read_next       (r_valid[1] && r_first[1]),
      .read_layer_next (fetch_layer_next),
      .rdata           (state_rdata),
      .write_next      (r_valid[3] && r_last[3]),
      .write_layer_next(r_layer[R_STAGES-1]),
      .wdata           (final_state)
  );

  crz_ram_1r1w #(
      .WORDS       (LDPC_EDGES),
      .WIDTH       (Z),
      .ALWAYS_MACRO(1'b1)
  ) u_sign_ram (
      .clk  (clk),
      .re   (issue_go),
      .raddr(issue_edge),
      .rdata(qsign_rdata),
      .we   (q_valid),
      .waddr(r_edge[R_STAGES]),
      .wdata(q_sign)
  );

  // Form variable-to-check messages and the new check state
  crz_ldpc_layer #(
      .Z(Z)
  ) u_layer (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .in_valid   (r_valid[3]),
      .in_first   (r_first[3]),
      .in_last    (r_last[3]),
      .in_index   (r_index[3]),
      .layer_valid(layer_valid[r_layer[3]]),
      .old_state  (old_state[r_parity[3]]),
      .old_qsign  (qsign_r3),
      .app        (app_rotated_q),
      .q_valid    (q_valid),
      .q          (q_data),
      .q_sign     (q_sign),
      .hd_old     (q_hd_old),
      .final_valid(final_valid),
      .final_state(final_state)
  );

  always_ff @(posedge clk) begin
    if (!dp_rst_n || engine_start) begin
      layer_valid <= '0;
      final_count <= '0;
      final_slot  <= '0;
    end else if (final_valid) begin
      layer_valid[r_layer[R_STAGES]] <= 1'b1;
      final_count <= final_count + 1'b1;
      final_slot <= (final_slot == 2'd2) ? 2'd0 : final_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid) wb_state[final_slot] <= final_state;
  end

  // Hold messages until the layer's check state is complete
  crz_ram_1r1w #(
      .WORDS       (QFIFO_WORDS),
      .WIDTH       (QFIFO_W),
      .ALWAYS_MACRO(1'b1)
  ) u_qfifo (
      .clk  (clk),
      .re   (wb_go),
      .raddr(qfifo_rptr),
      .rdata(qfifo_rdata),
      .we   (q_valid),
      .waddr(qfifo_wptr),
      .wdata({q_hd_old, q_data})
  );

  always_ff @(posedge clk) begin
    if (!dp_rst_n || engine_start) begin
      qfifo_wptr  <= '0;
      qfifo_rptr  <= '0;
      qfifo_count <= '0;
    end else begin
      if (q_valid) qfifo_wptr <= qfifo_wptr + 1'b1;
      if (wb_go) qfifo_rptr <= qfifo_rptr + 1'b1;
      qfifo_count <= qfifo_count + (QFIFO_ADDR_W + 1)'(issue_go) - (QFIFO_ADDR_W + 1)'(wb_go);
    end
  end

  // Write back one layer after another
  assign wb_start = (state == ENG_ITER) && !wb_active && !halt && !engine_stop
      && (final_count != wb_started);
  assign wb_go = wb_start || wb_active;

  always_ff @(posedge clk) begin
    if (!dp_rst_n || engine_start) begin
      wb_active <= 1'b0;
      wb_edge <= '0;
      wb_index <= '0;
      wb_layer <= '0;
      wb_slot <= '0;
      wb_started <= '0;
    end else if (wb_go) begin
      if (wb_index == IDX_W'(LDPC_LAYER_DEGREE[wb_layer] - 1)) begin
        wb_active <= 1'b0;
        wb_index  <= '0;
        wb_slot   <= (wb_slot == 2'd2) ? 2'd0 : wb_slot + 1'b1;
        if (wb_layer == LAYER_W'(LDPC_LAYERS - 1)) begin
          wb_layer <= '0;
          wb_edge  <= '0;
        end else begin
          wb_layer <= wb_layer + 1'b1;
          wb_edge  <= wb_edge + 1'b1;
        end
      end else begin
        wb_active <= 1'b1;
        wb_index  <= wb_index + 1'b1;
        wb_edge   <= wb_edge + 1'b1;
      end
      if (wb_start) wb_started <= wb_started + 1'b1;
    end
  end

  // Carry the edge through the write pipeline
  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      w_valid <= '0;
    end else begin
      w_valid <= {w_valid[W_STAGES-2:1], wb_go};
    end
  end

  always_ff @(posedge clk) begin
    w_index <= wb_index;
    w_slot  <= wb_slot;
    w_layer <= {w_layer[W_STAGES-2:1], wb_layer};
    w_row   <= {w_row[2:1], LAYER_W'(LDPC_EDGE_ROW[wb_edge])};
    w_col   <= {w_col[W_STAGES-2:1], LDPC_COL_W'(LDPC_EDGE_COL[wb_edge])};
    w_shift <= {w_shift[2:1], ROTATION_W'(LDPC_EDGE_SHIFT[wb_edge])};
    w_first <= {w_first[2:1], wb_index == '0};
    w_last  <= {w_last[W_STAGES-2:1], wb_index == IDX_W'(LDPC_LAYER_DEGREE[wb_layer] - 1)};
    for (int o = 0; o < 2; o++) begin
      w_other_valid[1][o] <= LDPC_EDGE_OTHER_ROW[wb_edge][o] >= 0;
      w_other_row[1][o]   <= LAYER_W'(LDPC_EDGE_OTHER_ROW[wb_edge][o]);
      w_other_shift[1][o] <= ROTATION_W'(LDPC_EDGE_OTHER_SHIFT[wb_edge][o]);
    end
    w_other_valid[3:2] <= w_other_valid[2:1];
    w_other_row[3:2]   <= w_other_row[2:1];
    w_other_shift[2]   <= w_other_shift[1];
  end

  // Add the new check messages
  crz_ldpc_update #(
      .Z(Z)
  ) u_update (
      .index (w_index),
      .state (wb_state[w_slot]),
      .q     (qfifo_rdata[APP_WORD_W-1:0]),
      .hd_old(qfifo_rdata[QFIFO_W-1:APP_WORD_W]),
      .app   (update_app),
      .hd    (update_hd),
      .flip  (update_flip)
  );

  always_ff @(posedge clk) begin
    if (!dp_rst_n || engine_start) begin
      wb_released <= '0;
    end else if (w_valid[1] && w_last[1]) begin
      wb_released <= wb_released + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    w2_app  <= update_app;
    w2_hd   <= update_hd;
    w2_flip <= update_flip;
  end

  // Rotate back to column order and spread flips to the other rows
  crz_ldpc_rotate #(
      .Z        (Z),
      .W        (APP_W),
      .LEFT     (1'b0),
      .FIRST_BIT(0),
      .LAST_BIT (LOW_LAST)
  ) u_write_rotate_low (
      .data_in (w2_app),
      .amount  (w_shift[2]),
      .data_out(w2_rotated)
  );

  for (genvar o = 0; o < 2; o++) begin : g_other
    crz_ldpc_rotate #(
        .Z        (Z),
        .W        (1),
        .LEFT     (1'b1),
        .FIRST_BIT(0),
        .LAST_BIT (ROTATION_W - 1)
    ) u_flip_rotate (
        .data_in (w2_flip),
        .amount  (w_other_shift[2][o]),
        .data_out(w2_other_flip[o])
    );
  end

  always_ff @(posedge clk) begin
    w3_app <= w2_rotated;
    w3_hd <= w2_hd;
    w3_other_flip <= w2_other_flip;
  end

  crz_ldpc_rotate #(
      .Z        (Z),
      .W        (APP_W),
      .LEFT     (1'b0),
      .FIRST_BIT(HIGH_FIRST),
      .LAST_BIT (ROTATION_W - 1)
  ) u_write_rotate_high (
      .data_in (w3_app),
      .amount  (w_shift[3]),
      .data_out(w3_rotated)
  );

  always_ff @(posedge clk) begin
    w4_app <= w3_rotated;
  end

  // Track the syndrome of the current decisions
  assign kill_w3 = halt || verdict;

  crz_ldpc_syndrome #(
      .Z(Z)
  ) u_syndrome (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .clear      (engine_start),
      .update     (w_valid[3] && !kill_w3),
      .row        (w_row[3]),
      .first      (w_first[3]),
      .hd         (w3_hd),
      .other_valid(w_other_valid[3]),
      .other_row  (w_other_row[3]),
      .other_flip (w3_other_flip),
      .all_zero   (all_zero),
      .all_known  (all_known)
  );

  // Stop after a layer that leaves a zero syndrome or ends the cap
  assign verdict = w_valid[4] && w_last[4] && !halt
      && ((all_known && all_zero) || (layers_done + 1'b1 == layer_limit));

  always_ff @(posedge clk) begin
    if (!dp_rst_n || engine_start) begin
      halt <= 1'b0;
      layers_done <= '0;
      iterations <= '0;
    end else if (w_valid[4] && w_last[4] && !halt) begin
      layers_done <= layers_done + 1'b1;
      if (w_layer[4] == '0) iterations <= iterations + 1'b1;
      if (verdict) halt <= 1'b1;
    end
  end

  // Keep the shortened bits at their known value
  for (genvar i = 0; i < Z; i++) begin : g_force
    assign w4_forced[i] = (w_col[4] == '0 && i < SHORTEN) ? APP_W'(APP_MAX) : w4_app[i];
  end

  assign app_wr_en   = w_valid[4] && !halt;

  // Include the message stage so that no read of a stopped job reaches the next one
  assign pipes_empty = !(|r_valid) && !q_valid && !(|w_valid) && !wb_active;

  crz_ldpc_app_mem #(
      .WIDTH(APP_WORD_W)
  ) u_app (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .clear_pending(engine_start),
      .iter_buffer  (engine_buffer),
      .rd_en        (issue_go),
      .rd_col       (issue_col),
      .rd_col_next  (issue_col_next),
      .rd_data      (app_rdata),
      .wr_en        (app_wr_en),
      .wr_col       (w_col[4]),
      .wr_col_next  (w_col[3]),
      .wr_data      (w4_forced),
      .load_en      (load_en),
      .load_buffer  (load_buffer),
      .load_col     (load_col),
      .load_data    (load_data),
      .out_en       (out_en),
      .out_buffer   (out_buffer),
      .out_col      (out_col),
      .out_data     (out_data),
      .pending      (pending),
      .bank_queued  (bank_queued),
      .write_due    (write_due),
      .write_due_col(write_due_col),
      .queues_empty (queues_empty)
  );

endmodule
