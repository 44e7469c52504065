// Sector manager with flat ports for block layout

module crz_sector_manager_syn
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = LLR_SLOTS,
    parameter int unsigned Z = LDPC_Z
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           chan_rst,
    input  crz_global_t                                    cfg_glb,
    input  crz_target_t                                    cfg_bank0_target,
    input  crz_sd_param_t                                  cfg_bank0_sd,
    input  crz_dec_param_t                                 cfg_bank0_dec,
    input  crz_target_t                                    cfg_bank1_target,
    input  crz_sd_param_t                                  cfg_bank1_sd,
    input  crz_dec_param_t                                 cfg_bank1_dec,
    input  logic                                           fmt_alloc_req,
    output logic                                           fmt_alloc_ack,
    output logic                                           fmt_alloc_ok,
    output logic             [             1:0]            fmt_alloc_llr_slot,
    input  logic                                           fmt_rec_valid,
    input  logic             [       SEQ_W-1:0]            fmt_rec_seq,
    input  logic             [      ZONE_W-1:0]            fmt_rec_zone,
    input  crz_result_e                                    fmt_rec_result,
    input  logic                                           fmt_rec_captured,
    input  logic                                           fmt_rec_has_data,
    input  logic             [            13:0]            fmt_rec_erased_bits,
    input  logic             [             4:0]            fmt_rec_range_count,
    input  crz_erase_range_t [ERASE_RANGES-1:0]            fmt_rec_ranges,
    input  logic                                           frame_valid,
    input  logic                                           frame_first,
    input  logic                                           frame_last,
    input  logic             [       LANES-1:0][ EQ_W-1:0] frame_y,
    input  logic             [       LANES-1:0]            frame_erase,
    input  logic             [             1:0]            frame_llr_slot,
    input  crz_ctx_t                                       frame_ctx,
    input  logic                                           live_llr_valid,
    input  logic                                           live_llr_first,
    input  logic                                           live_llr_last,
    input  logic             [       LANES-1:0][LLR_W-1:0] live_llr_llr,
    input  logic             [             1:0]            live_llr_llr_slot,
    input  logic                                           replay_llr_valid,
    input  logic                                           replay_llr_first,
    input  logic                                           replay_llr_last,
    input  logic             [       LANES-1:0][LLR_W-1:0] replay_llr_llr,
    input  logic             [             1:0]            replay_llr_llr_slot,
    output logic                                           replay_valid,
    input  logic                                           replay_ready,
    output logic                                           replay_first,
    output logic                                           replay_last,
    output logic             [       LANES-1:0][ EQ_W-1:0] replay_y,
    output logic             [       LANES-1:0]            replay_erase,
    output logic             [       LANES-1:0][LLR_W-1:0] replay_apriori,
    output logic             [             1:0]            replay_llr_slot,
    output crz_ctx_t                                       replay_ctx,
    output logic                                           job_req_valid,
    input  logic                                           job_req_ready,
    output crz_dec_job_t                                   job_req,
    output logic                                           job_stop,
    output logic             [   LLR_SLOTS-1:0]            job_stop_slots,
    input  logic                                           job_done_valid,
    input  crz_dec_done_t                                  job_done,
    input  logic                                           llr_rd_en,
    input  logic             [             1:0]            llr_rd_slot,
    input  logic             [  LDPC_COL_W-1:0]            llr_rd_col,
    output logic             [           Z-1:0][LLR_W-1:0] llr_rd_data,
    input  logic                                           ext_valid,
    input  logic                                           ext_slot,
    input  logic             [  LDPC_COL_W-1:0]            ext_col,
    input  logic             [           Z-1:0][LLR_W-1:0] ext_data,
    output logic                                           desc_valid,
    input  logic                                           desc_ready,
    output crz_desc_t                                      desc_desc,
    input  logic                                           desc_free_valid,
    input  logic                                           desc_free_slot,
    input  logic                                           retain_release_cmd,
    input  logic                                           retain_redecode_cmd,
    input  logic             [       SEQ_W-1:0]            retain_redecode_seq,
    input  logic                                           retain_redecode_bank,
    input  logic             [      ZONE_W-1:0]            retain_redecode_zone,
    input  crz_retry_e                                     retain_redecode_retry,
    output logic                                           retain_retained,
    output logic             [       SEQ_W-1:0]            retain_retained_seq,
    output logic                                           retain_busy,
    output logic                                           retain_refused,
    output logic                                           status_lost
);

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

  // Flatten the interfaces, with only the zone fields that the manager keeps
  assign cfg.chan_rst = chan_rst;
  assign cfg.glb = cfg_glb;
  assign cfg.bank[0].target = cfg_bank0_target;
  assign cfg.bank[0].sd = cfg_bank0_sd;
  assign cfg.bank[0].dec = cfg_bank0_dec;
  assign cfg.bank[1].target = cfg_bank1_target;
  assign cfg.bank[1].sd = cfg_bank1_sd;
  assign cfg.bank[1].dec = cfg_bank1_dec;
  assign fmt.alloc_req = fmt_alloc_req;
  assign fmt_alloc_ack = fmt.alloc_ack;
  assign fmt_alloc_ok = fmt.alloc_ok;
  assign fmt_alloc_llr_slot = fmt.alloc_llr_slot;
  assign fmt.rec_valid = fmt_rec_valid;
  assign fmt.rec_seq = fmt_rec_seq;
  assign fmt.rec_zone = fmt_rec_zone;
  assign fmt.rec_result = fmt_rec_result;
  assign fmt.rec_captured = fmt_rec_captured;
  assign fmt.rec_has_data = fmt_rec_has_data;
  assign fmt.rec_erased_bits = fmt_rec_erased_bits;
  assign fmt.rec_range_count = fmt_rec_range_count;
  assign fmt.rec_ranges = fmt_rec_ranges;
  assign frame.valid = frame_valid;
  assign frame.first = frame_first;
  assign frame.last = frame_last;
  assign frame.y = frame_y;
  assign frame.erase = frame_erase;
  assign frame.llr_slot = frame_llr_slot;
  assign frame.ctx = frame_ctx;
  assign live_llr.valid = live_llr_valid;
  assign live_llr.first = live_llr_first;
  assign live_llr.last = live_llr_last;
  assign live_llr.llr = live_llr_llr;
  assign live_llr.llr_slot = live_llr_llr_slot;
  assign replay_llr.valid = replay_llr_valid;
  assign replay_llr.first = replay_llr_first;
  assign replay_llr.last = replay_llr_last;
  assign replay_llr.llr = replay_llr_llr;
  assign replay_llr.llr_slot = replay_llr_llr_slot;
  assign replay_valid = replay.valid;
  assign replay.ready = replay_ready;
  assign replay_first = replay.first;
  assign replay_last = replay.last;
  assign replay_y = replay.y;
  assign replay_erase = replay.erase;
  assign replay_apriori = replay.apriori;
  assign replay_llr_slot = replay.llr_slot;
  assign replay_ctx = replay.ctx;
  assign job_req_valid = job.req_valid;
  assign job.req_ready = job_req_ready;
  assign job_req = job.req;
  assign job_stop = job.stop;
  assign job_stop_slots = job.stop_slots;
  assign job.done_valid = job_done_valid;
  assign job.done = job_done;
  assign llr_rd.en = llr_rd_en;
  assign llr_rd.slot = llr_rd_slot;
  assign llr_rd.col = llr_rd_col;
  assign llr_rd_data = llr_rd.data;
  assign ext.valid = ext_valid;
  assign ext.slot = ext_slot;
  assign ext.col = ext_col;
  assign ext.data = ext_data;
  assign desc_valid = desc.valid;
  assign desc.ready = desc_ready;
  assign desc_desc = desc.desc;
  assign desc.free_valid = desc_free_valid;
  assign desc.free_slot = desc_free_slot;
  assign retain.release_cmd = retain_release_cmd;
  assign retain.redecode_cmd = retain_redecode_cmd;
  assign retain.redecode_seq = retain_redecode_seq;
  assign retain.redecode_bank = retain_redecode_bank;
  assign retain.redecode_zone = retain_redecode_zone;
  assign retain.redecode_retry = retain_redecode_retry;
  assign retain_retained = retain.retained;
  assign retain_retained_seq = retain.retained_seq;
  assign retain_busy = retain.busy;
  assign retain_refused = retain.refused;

  crz_sector_manager #(
      .LANES(LANES),
      .SLOTS(SLOTS),
      .Z    (Z)
  ) u_manager (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .fmt        (fmt),
      .frame      (frame),
      .live_llr   (live_llr),
      .replay_llr (replay_llr),
      .replay     (replay),
      .job        (job),
      .llr_rd     (llr_rd),
      .ext        (ext),
      .desc       (desc),
      .retain     (retain),
      .status_lost(status_lost)
  );

endmodule
