// Soft detector

module crz_soft_detector
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned LANES  = 8,
    parameter bit          LIVE   = 1,
    parameter bit          REPLAY = 0
) (
    input logic            clk,
    input logic            rst_n,
          crz_cfg_if.unit  cfg,
          crz_frame_if.dst live,
          crz_frame_if.dst replay,
          crz_llr_if.src   live_llr,
          crz_llr_if.src   replay_llr
);

  localparam bit SHARED = LIVE && REPLAY;
  localparam int unsigned ROWS = WIN_SPAN / LANES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned OUT_ROWS = WIN_PAYLOAD / LANES;
  localparam int unsigned OUT_ROW_W = $clog2(OUT_ROWS);
  localparam int unsigned SAMPLE_W = EQ_W + 1 + LLR_W;
  localparam bit [1:0] ENABLED = {REPLAY, LIVE};

  // Clear the datapath on either reset
  logic unit_rst_n;

  always_comb unit_rst_n = rst_n && !cfg.chan_rst;

  // Per-source signals, index 0 live and 1 replay
  logic                                                             src_ready       [2];
  logic                                                             src_alloc       [2];
  logic          [ENGINE_W-1:0]                                     src_alloc_engine[2];
  logic                                                             src_alloc_buffer[2];
  crz_sd_win_t                                                      src_alloc_win   [2];
  logic                                                             src_cur_en      [2];
  logic          [ENGINE_W-1:0]                                     src_cur_engine  [2];
  logic                                                             src_cur_buffer  [2];
  logic          [   ROW_W-1:0]                                     src_cur_row     [2];
  logic                                                             src_prev_en     [2];
  logic          [ENGINE_W-1:0]                                     src_prev_engine [2];
  logic                                                             src_prev_buffer [2];
  logic          [   ROW_W-1:0]                                     src_prev_row    [2];
  logic          [   LANES-1:0][SAMPLE_W-1:0]                       src_row_data    [2];
  logic                                                             src_prev_done   [2];
  logic                                                             src_cur_done    [2];
  logic                                                             src_cut         [2];
  logic                                                             src_conflict    [2];
  logic                                                             src_length_error[2];
  logic          [ENGINE_W-1:0]                                     src_rd_engine   [2];
  logic                                                             src_rd_half     [2];
  logic          [ OUT_ROW_W:0]                                     src_rd_row      [2];
  logic                                                             src_rd_free     [2];
  logic                                                             src_out_valid   [2];
  logic                                                             src_out_first   [2];
  logic                                                             src_out_last    [2];
  logic          [   LANES-1:0][   LLR_W-1:0]                       src_out_llr     [2];
  logic          [         1:0]                                     src_out_slot    [2];

  // Engine-side signals
  crz_sd_store_e [ ENGINES-1:0][         1:0]                       store_state;
  crz_sd_half_e  [ ENGINES-1:0][         1:0]                       half_state;
  logic          [ ENGINES-1:0][         1:0]                       half_first;
  logic          [ ENGINES-1:0][         1:0]                       half_last;
  logic          [ ENGINES-1:0][         1:0]                       half_end;
  logic          [ ENGINES-1:0][         1:0][      1:0]            half_slot;
  logic          [ ENGINES-1:0][         1:0][LANES-1:0][LLR_W-1:0] rd_llr;

  // Frame inputs
  logic                                                             frame_valid     [2];
  logic                                                             frame_first     [2];
  logic                                                             frame_last      [2];
  logic          [   LANES-1:0][    EQ_W-1:0]                       frame_y         [2];
  logic          [   LANES-1:0]                                     frame_erase     [2];
  logic          [   LANES-1:0][   LLR_W-1:0]                       frame_apriori   [2];
  logic          [         1:0]                                     frame_slot      [2];
  crz_ctx_t                                                         frame_ctx       [2];

  always_comb begin
    frame_valid[0]   = live.valid;
    frame_first[0]   = live.first;
    frame_last[0]    = live.last;
    frame_y[0]       = live.y;
    frame_erase[0]   = live.erase;
    frame_apriori[0] = live.apriori;
    frame_slot[0]    = live.llr_slot;
    frame_ctx[0]     = live.ctx;
    frame_valid[1]   = replay.valid;
    frame_first[1]   = replay.first;
    frame_last[1]    = replay.last;
    frame_y[1]       = replay.y;
    frame_erase[1]   = replay.erase;
    frame_apriori[1] = replay.apriori;
    frame_slot[1]    = replay.llr_slot;
    frame_ctx[1]     = replay.ctx;
  end

  // Dispatch and reorder each source
  for (genvar src = 0; src < 2; src++) begin : g_source
    if (ENABLED[src]) begin : g_on
      crz_sd_dispatch #(
          .LANES (LANES),
          .SHARED(SHARED),
          .SOURCE(src[0]),
          .HOLD  (src[0])
      ) u_dispatch (
          .clk         (clk),
          .rst_n       (unit_rst_n),
          .valid       (frame_valid[src]),
          .first       (frame_first[src]),
          .last        (frame_last[src]),
          .y           (frame_y[src]),
          .erase       (frame_erase[src]),
          .apriori     (frame_apriori[src]),
          .llr_slot    (frame_slot[src]),
          .ctx         (frame_ctx[src]),
          .ready       (src_ready[src]),
          .store_state (store_state),
          .alloc       (src_alloc[src]),
          .alloc_engine(src_alloc_engine[src]),
          .alloc_buffer(src_alloc_buffer[src]),
          .alloc_win   (src_alloc_win[src]),
          .cur_en      (src_cur_en[src]),
          .cur_engine  (src_cur_engine[src]),
          .cur_buffer  (src_cur_buffer[src]),
          .cur_row     (src_cur_row[src]),
          .prev_en     (src_prev_en[src]),
          .prev_engine (src_prev_engine[src]),
          .prev_buffer (src_prev_buffer[src]),
          .prev_row    (src_prev_row[src]),
          .row_data    (src_row_data[src]),
          .prev_done   (src_prev_done[src]),
          .cur_done    (src_cur_done[src]),
          .cut         (src_cut[src]),
          .conflict    (src_conflict[src]),
          .length_error(src_length_error[src])
      );

      crz_sd_reorder #(
          .LANES (LANES),
          .SHARED(SHARED),
          .SOURCE(src[0])
      ) u_reorder (
          .clk       (clk),
          .rst_n     (unit_rst_n),
          .half_state(half_state),
          .half_first(half_first),
          .half_last (half_last),
          .half_end  (half_end),
          .half_slot (half_slot),
          .rd_llr    (rd_llr),
          .rd_engine (src_rd_engine[src]),
          .rd_half   (src_rd_half[src]),
          .rd_row    (src_rd_row[src]),
          .rd_free   (src_rd_free[src]),
          .out_valid (src_out_valid[src]),
          .out_first (src_out_first[src]),
          .out_last  (src_out_last[src]),
          .out_llr   (src_out_llr[src]),
          .out_slot  (src_out_slot[src])
      );
    end else begin : g_off
      always_comb begin
        src_ready[src]        = 1'b0;
        src_alloc[src]        = 1'b0;
        src_alloc_engine[src] = '0;
        src_alloc_buffer[src] = 1'b0;
        src_alloc_win[src]    = '0;
        src_cur_en[src]       = 1'b0;
        src_cur_engine[src]   = '0;
        src_cur_buffer[src]   = 1'b0;
        src_cur_row[src]      = '0;
        src_prev_en[src]      = 1'b0;
        src_prev_engine[src]  = '0;
        src_prev_buffer[src]  = 1'b0;
        src_prev_row[src]     = '0;
        src_row_data[src]     = '0;
        src_prev_done[src]    = 1'b0;
        src_cur_done[src]     = 1'b0;
        src_cut[src]          = 1'b0;
        src_conflict[src]     = 1'b0;
        src_length_error[src] = 1'b0;
        src_rd_engine[src]    = '0;
        src_rd_half[src]      = 1'b0;
        src_rd_row[src]       = '0;
        src_rd_free[src]      = 1'b0;
        src_out_valid[src]    = 1'b0;
        src_out_first[src]    = 1'b0;
        src_out_last[src]     = 1'b0;
        src_out_llr[src]      = '0;
        src_out_slot[src]     = '0;
      end
    end
  end

  // Engines
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    logic        [1:0]                            alloc;
    crz_sd_win_t [1:0]                            alloc_win;
    logic        [1:0]                            complete;
    logic        [1:0]                            complete_cut;
    logic        [1:0]                            complete_end;
    logic        [1:0][  ROW_W-1:0]               complete_row;
    logic        [1:0]                            wr_en;
    logic        [1:0][  ROW_W-1:0]               wr_row;
    logic        [1:0][  LANES-1:0][SAMPLE_W-1:0] wr_data;
    logic        [1:0]                            rd_free;
    logic        [1:0][OUT_ROW_W:0]               rd_row;

    // Route each buffer to the source that owns it
    always_comb begin
      for (int b = 0; b < 2; b++) begin
        logic src;
        src = SHARED ? b[0] : !LIVE;
        alloc[b] = src_alloc[src] && src_alloc_engine[src] == ENGINE_W'(e) &&
            src_alloc_buffer[src] == b[0];
        alloc_win[b] = src_alloc_win[src];
        complete[b] = 1'b0;
        complete_cut[b] = src_cut[src];
        complete_end[b] = 1'b0;
        complete_row[b] = src_cur_row[src];
        if (src_cur_done[src] && src_cur_engine[src] == ENGINE_W'(e) &&
            src_cur_buffer[src] == b[0]) begin
          complete[b] = 1'b1;
          complete_end[b] = 1'b1;
        end
        if (src_prev_done[src] && src_prev_engine[src] == ENGINE_W'(e) &&
            src_prev_buffer[src] == b[0]) begin
          complete[b] = 1'b1;
          complete_row[b] = src_prev_row[src];
        end
        wr_en[b]  = 1'b0;
        wr_row[b] = src_cur_row[src];
        if (src_cur_en[src] && src_cur_engine[src] == ENGINE_W'(e) &&
            src_cur_buffer[src] == b[0]) begin
          wr_en[b] = 1'b1;
        end
        if (src_prev_en[src] && src_prev_engine[src] == ENGINE_W'(e) &&
            src_prev_buffer[src] == b[0]) begin
          wr_en[b]  = 1'b1;
          wr_row[b] = src_prev_row[src];
        end
        wr_data[b] = src_row_data[src];
        rd_free[b] = src_rd_free[src] && src_rd_engine[src] == ENGINE_W'(e) &&
            src_rd_half[src] == b[0];
        rd_row[b] = src_rd_row[src];
      end
    end

    crz_sd_engine #(
        .LANES (LANES),
        .SHARED(SHARED)
    ) u_engine (
        .clk         (clk),
        .rst_n       (unit_rst_n),
        .alloc       (alloc),
        .alloc_win   (alloc_win),
        .complete    (complete),
        .complete_cut(complete_cut),
        .complete_end(complete_end),
        .complete_row(complete_row),
        .wr_en       (wr_en),
        .wr_row      (wr_row),
        .wr_data     (wr_data),
        .store_state (store_state[e]),
        .half_state  (half_state[e]),
        .half_first  (half_first[e]),
        .half_last   (half_last[e]),
        .half_end    (half_end[e]),
        .half_slot   (half_slot[e]),
        .rd_free     (rd_free),
        .rd_row      (rd_row),
        .rd_llr      (rd_llr[e])
    );
  end

  // Drive the ports
  always_comb begin
    live.ready          = LIVE ? unit_rst_n : 1'b0;
    replay.ready        = REPLAY ? src_ready[1] && unit_rst_n : 1'b0;
    live_llr.valid      = src_out_valid[0];
    live_llr.first      = src_out_first[0];
    live_llr.last       = src_out_last[0];
    live_llr.llr        = src_out_llr[0];
    live_llr.llr_slot   = src_out_slot[0];
    replay_llr.valid    = src_out_valid[1];
    replay_llr.first    = src_out_first[1];
    replay_llr.last     = src_out_last[1];
    replay_llr.llr      = src_out_llr[1];
    replay_llr.llr_slot = src_out_slot[1];
  end

endmodule
