// Sector manager

module crz_sector_manager
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS,
    parameter int unsigned Z = crz_pkg::LDPC_Z
) (
    input  logic              clk,
    input  logic              rst_n,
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
           crz_retain_if.mgr  retain,
    output logic              status_lost
);

  logic chan_rst;

  crz_manager_table_if #(.SLOTS(SLOTS)) sector_table ();

  // Sector table
  logic [SLOTS-1:0][1:0] sector_sample;
  logic [SLOTS-1:0][DESC_W-1:0] sector_desc;
  logic [SLOTS-1:0][13:0] sector_erased;
  logic [SLOTS-1:0] sector_ap;
  crz_erase_range_t [SLOTS-1:0][ERASE_RANGES-1:0] sector_ranges;
  logic [SLOTS-1:0][4:0] sector_range_count;
  logic [1:0] replay_sample;
  logic [1:0] capture_count;

  // Allocation

  // Scheduling
  logic finish_ok;
  logic [ITER_W-1:0] finish_iters;
  logic [15:0] finish_corrected;
  logic finish_data;
  logic finish_second;
  logic finish_retain;

  // Replay detector
  logic replay_start_q;
  logic [1:0] replay_slot_q;
  logic replay_zero_q;
  logic replay_cut;
  logic replay_reader_busy;
  logic sample_en;
  logic [$clog2((FRAME_BITS+LANES-1)/LANES)-1:0] sample_addr;
  logic [LANES-1:0][EQ_W:0] sample_data;
  logic sample_collision;
  logic ap_collision;

  // Retained slot and re-decode
  logic retained_valid;
  logic [1:0] retained_sample;
  logic [13:0] retained_erased;
  crz_erase_range_t [ERASE_RANGES-1:0] retained_ranges;
  logic [4:0] retained_range_count;
  logic redecode_accepted;
  logic redecode_running;
  logic redecode_abandon;
  logic redecode_push;
  logic redecode_push_taken;
  logic redecode_result;
  logic redecode_drop;
  logic redecode_drop_slot;
  logic retain_release;
  crz_desc_t redecode_desc;
  crz_desc_t redecode_fill_desc;
  crz_ctx_t redecode_ctx;

  // Buffer traffic
  logic [1:0] fill_done;
  logic [1:0][1:0] fill_slot;
  logic llr_collision;

  // Descriptor queue
  logic [DESC_W-1:0] desc_push_index;
  logic rec_dropped;

  // Erasure pointers
  logic erase_start;
  logic [1:0] erase_pick;
  logic erase_pick_ap;
  logic erase_busy;
  logic [1:0] erase_slot;
  logic erase_ap;
  logic erase_done;
  logic erase_mem_en;
  logic erase_mem_we;
  logic [SLOTS-1:0] erase_info_sel;
  logic [SLOTS-1:0] erase_parity_sel;
  logic [LDPC_COL_W-1:0] erase_mem_col;
  logic [Z-1:0][LLR_W-1:0] erase_mem_wdata;
  logic [Z-1:0][LLR_W-1:0] erase_llr_rdata;
  logic [Z-1:0][LLR_W-1:0] erase_ap_rdata;

  assign chan_rst = cfg.chan_rst;

  crz_manager_slots #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chan_rst            (chan_rst),
      .sector_table        (sector_table),
      .fmt                 (fmt),
      .frame               (frame),
      .free_valid          (desc.free_valid),
      .free_slot           (desc.free_slot),
      .fill_done           (fill_done),
      .fill_slot           (fill_slot),
      .desc_push_index     (desc_push_index),
      .rec_dropped         (rec_dropped),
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
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_scheduler (
      .clk               (clk),
      .rst_n             (rst_n),
      .chan_rst          (chan_rst),
      .sector_table      (sector_table),
      .job               (job),
      .alloc_req         (fmt.alloc_req),
      .retained_valid    (retained_valid),
      .redecode_accepted (redecode_accepted),
      .redecode_abandon  (redecode_abandon),
      .redecode_push     (redecode_push),
      .retain_release    (retain_release),
      .replay_reader_busy(replay_reader_busy),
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

  crz_manager_status #(
      .SLOTS(SLOTS)
  ) u_status (
      .clk                (clk),
      .rst_n              (rst_n),
      .chan_rst           (chan_rst),
      .desc               (desc),
      .rec_valid          (fmt.rec_valid),
      .rec_seq            (fmt.rec_seq),
      .rec_zone           (fmt.rec_zone),
      .rec_result         (fmt.rec_result),
      .rec_captured       (fmt.rec_captured),
      .rec_has_data       (fmt.rec_has_data),
      .capture_count      (capture_count),
      .finish             (sector_table.finish),
      .finish_slot        (sector_table.finish_slot),
      .finish_ok          (finish_ok),
      .finish_iters       (finish_iters),
      .finish_corrected   (finish_corrected),
      .finish_data        (finish_data),
      .finish_second      (finish_second),
      .finish_retain      (finish_retain),
      .sector_desc        (sector_desc),
      .sector_ctx         (sector_table.sector_ctx),
      .sector_out         (sector_table.sector_out),
      .sector_erased      (sector_erased),
      .done_slot          (sector_table.done_slot),
      .done_ok            (job.done.syndrome_ok),
      .done_iters         (job.done.iters),
      .done_corrected     (job.done.corrected_bits),
      .redecode_push      (redecode_push),
      .redecode_abandon   (redecode_abandon),
      .redecode_desc      (redecode_desc),
      .redecode_push_taken(redecode_push_taken),
      .redecode_fill_desc (redecode_fill_desc),
      .desc_push_index    (desc_push_index),
      .rec_dropped        (rec_dropped),
      .status_lost        (status_lost)
  );

  crz_manager_erase #(
      .SLOTS(SLOTS),
      .Z    (Z)
  ) u_erase (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (chan_rst),
      .start         (erase_start),
      .start_slot    (erase_pick),
      .start_ap      (erase_pick_ap),
      .start_count   (sector_range_count[erase_pick]),
      .start_ranges  (sector_ranges[erase_pick]),
      .busy          (erase_busy),
      .slot          (erase_slot),
      .ap            (erase_ap),
      .done          (erase_done),
      .mem_en        (erase_mem_en),
      .mem_we        (erase_mem_we),
      .llr_info_sel  (erase_info_sel),
      .llr_parity_sel(erase_parity_sel),
      .mem_col       (erase_mem_col),
      .mem_wdata     (erase_mem_wdata),
      .mem_rdata     (erase_ap ? erase_ap_rdata : erase_llr_rdata)
  );

  // Write LLRs in codeword order and keep them for the decoder
  crz_manager_llr_store #(
      .LANES(LANES),
      .SLOTS(SLOTS),
      .Z    (Z)
  ) u_llr_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (chan_rst),
      .live_llr        (live_llr),
      .replay_llr      (replay_llr),
      .rd              (llr_rd),
      .fill_done       (fill_done),
      .fill_slot       (fill_slot),
      .erase_en        (erase_mem_en && !erase_ap),
      .erase_info_sel  (erase_info_sel),
      .erase_parity_sel(erase_parity_sel),
      .erase_we        (erase_mem_we),
      .erase_slot      (erase_slot),
      .erase_col       (erase_mem_col),
      .erase_wdata     (erase_mem_wdata),
      .erase_rdata     (erase_llr_rdata),
      .collision       (llr_collision)
  );

  crz_manager_samples #(
      .LANES(LANES)
  ) u_samples (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (chan_rst),
      .frame     (frame),
      .frame_slot(sector_sample[frame.llr_slot]),
      .read_en   (sample_en),
      .read_slot (replay_sample),
      .read_addr (sample_addr),
      .read_data (sample_data),
      .collision (sample_collision)
  );

  crz_manager_replay #(
      .LANES(LANES),
      .Z    (Z)
  ) u_replay (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (chan_rst),
      .ext           (ext),
      .start         (replay_start_q),
      .start_llr_slot(replay_slot_q),
      .start_ap_slot (sector_ap[replay_slot_q]),
      .start_zero_ap (replay_zero_q),
      .start_ctx     (sector_table.sector_ctx[replay_slot_q]),
      .cut           (replay_cut),
      .busy          (replay_reader_busy),
      .sample_en     (sample_en),
      .sample_addr   (sample_addr),
      .sample_data   (sample_data),
      .replay        (replay),
      .erase_en      (erase_mem_en && erase_ap),
      .erase_we      (erase_mem_we),
      .erase_slot    (sector_ap[erase_slot]),
      .erase_col     (erase_mem_col),
      .erase_wdata   (erase_mem_wdata),
      .erase_rdata   (erase_ap_rdata),
      .collision     (ap_collision)
  );

  // Keep the retained slot and take re-decode commands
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
      .result_desc         (redecode_fill_desc),
      .push_taken          (redecode_push_taken),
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

endmodule
