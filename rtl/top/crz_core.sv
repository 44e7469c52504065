// Read channel core

module crz_core
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [    LANES*ADC_W-1:0] adc_data,
    output logic [    GAIN_CODE_W-1:0] afe_gain_code,
    output logic [   PHASE_CODE_W-1:0] afe_phase_code,
    output logic                       afe_ta_flag,
    output logic [          LANES-1:0] wr_nrz,
    output logic [LANES*PRECOMP_W-1:0] wr_precomp,
    output logic                       wr_enable,
    input  logic                       rd_gate,
    input  logic                       wr_gate,
    input  logic                       s_axis_wr_tvalid,
    output logic                       s_axis_wr_tready,
    input  logic [          AXI_W-1:0] s_axis_wr_tdata,
    input  logic                       s_axis_wr_tlast,
    output logic                       m_axis_rd_tvalid,
    input  logic                       m_axis_rd_tready,
    output logic [          AXI_W-1:0] m_axis_rd_tdata,
    output logic                       m_axis_rd_tlast,
    output logic                       m_axis_st_tvalid,
    input  logic                       m_axis_st_tready,
    output logic [       STATUS_W-1:0] m_axis_st_tdata,
    input  logic [     APB_ADDR_W-1:0] paddr,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic [     APB_DATA_W-1:0] pwdata,
    input  logic [                3:0] pstrb,
    input  logic [                2:0] pprot,
    output logic                       pready,
    output logic [     APB_DATA_W-1:0] prdata,
    output logic                       pslverr,
    output logic                       irq
);

  localparam bit SHARED_DETECTOR = (LANES < LANES_LARGE);

  // Interfaces between the units
  crz_apb_if apb (.clk(clk));
  crz_cfg_if cfg (.clk(clk));
  crz_zone_ctl_if zone (.clk(clk));
  crz_retain_if retain (.clk(clk));
  crz_gate_if rd_gate_q (.clk(clk));
  crz_gate_if wr_gate_q (.clk(clk));
  crz_sample_if #(
      .LANES(LANES),
      .W(ADC_W)
  ) adc (
      .clk(clk)
  );
  crz_sample_if #(
      .LANES(LANES),
      .W(FE_W)
  ) fe (
      .clk(clk)
  );
  crz_sample_if #(
      .LANES(LANES),
      .W(EQ_W)
  ) eq (
      .clk(clk)
  );
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_if acq (.clk(clk));
  crz_acq_est_if est (.clk(clk));
  crz_loop_err_if loop_err (.clk(clk));
  crz_frame_if #(.LANES(LANES)) live_frame (.clk(clk));
  crz_frame_if #(.LANES(LANES)) replay_frame (.clk(clk));
  crz_llr_if #(.LANES(LANES)) live_llr (.clk(clk));
  crz_llr_if #(.LANES(LANES)) replay_llr (.clk(clk));
  crz_fmt_mgr_if fmt_mgr (.clk(clk));
  crz_dec_job_if job (.clk(clk));
  crz_llr_rd_if llr_rd (.clk(clk));
  crz_col_wr_if #(.W(1)) hd (.clk(clk));
  crz_col_wr_if #(.W(LLR_W)) ext (.clk(clk));
  crz_desc_if sector_desc (.clk(clk));
  crz_axis_if #(.W(AXI_W)) wr_axis (.clk(clk));
  crz_axis_if #(.W(AXI_W)) rd_axis (.clk(clk));
  crz_status_if rd_status (.clk(clk));
  crz_status_if wr_status (.clk(clk));
  logic wr_status_lost;
  logic rd_status_lost;
  crz_status_if merged_status (.clk(clk));

  // APB pins
  assign apb.paddr           = paddr;
  assign apb.psel            = psel;
  assign apb.penable         = penable;
  assign apb.pwrite          = pwrite;
  assign apb.pwdata          = pwdata;
  assign apb.pstrb           = pstrb;
  assign apb.pprot           = pprot;
  assign pready              = apb.pready;
  assign prdata              = apb.prdata;
  assign pslverr             = apb.pslverr;

  // AXI pins
  assign wr_axis.tvalid      = s_axis_wr_tvalid;
  assign wr_axis.tdata       = s_axis_wr_tdata;
  assign wr_axis.tlast       = s_axis_wr_tlast;
  assign s_axis_wr_tready    = wr_axis.tready;

  assign m_axis_rd_tvalid    = rd_axis.tvalid;
  assign m_axis_rd_tdata     = rd_axis.tdata;
  assign m_axis_rd_tlast     = rd_axis.tlast;
  assign rd_axis.tready      = m_axis_rd_tready;

  assign m_axis_st_tvalid    = merged_status.valid;
  assign m_axis_st_tdata     = merged_status.status;
  assign merged_status.ready = m_axis_st_tready;

  // Register control and statistics
  crz_loop_state_t                             loop_state;
  // The front end drives only the asperity and dropout event bits
  /* verilator lint_off UNUSEDSIGNAL */
  crz_event_t                                  fe_events;
  /* verilator lint_on UNUSEDSIGNAL */
  crz_event_t                                  events;
  logic                                        overlap_event;
  logic            [EQ_TAPS-1:0][EQ_TAP_W-1:0] eq_taps;
  logic signed     [        7:0]               dc_offset;
  logic signed     [ FREQ_W-1:0]               freq;

  assign loop_state.gain_code    = afe_gain_code;
  assign loop_state.phase_code   = afe_phase_code;
  assign loop_state.freq         = freq;
  assign loop_state.eq_taps      = eq_taps;
  assign loop_state.dc_offset    = dc_offset;

  assign events.ta_event         = fe_events.ta_event;
  assign events.dropout_event    = fe_events.dropout_event;
  assign events.redecode_refused = retain.refused;
  assign events.gate_overlap     = overlap_event;

  crz_control u_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb           (apb),
      .cfg           (cfg),
      .zone          (zone),
      .retain        (retain),
      .loop_state    (loop_state),
      .events        (events),
      .status        (merged_status),
      .wr_status_lost(wr_status_lost),
      .rd_status_lost(rd_status_lost),
      .irq           (irq)
  );

  // Gate qualification
  crz_gate u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .chan_rst     (cfg.chan_rst),
      .rd_gate_in   (rd_gate),
      .wr_gate_in   (wr_gate),
      .zone         (zone),
      .rd           (rd_gate_q),
      .wr           (wr_gate_q),
      .overlap_event(overlap_event)
  );

  // Align the samples with the qualified read gate
  logic [LANES*ADC_W-1:0] adc_stage1;
  logic [LANES*ADC_W-1:0] adc_stage2;

  always_ff @(posedge clk) begin
    adc_stage1 <= adc_data;
    adc_stage2 <= adc_stage1;
  end

  assign adc.valid = rd_gate_q.gate;
  assign adc.data  = adc_stage2;
  assign adc.erase = '0;
  assign adc.tag   = rd_gate_q.tag;

  // Live read path
  logic [LANES-1:0] acq_flag;
  logic [LANES-1:0][ADC_W-1:0] next_samples;

  assign next_samples = adc_stage1;

  crz_frontend #(
      .LANES(LANES)
  ) u_frontend (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .adc      (adc),
      .dec      (dec),
      .fe       (fe),
      .ta_flag  (afe_ta_flag),
      .acq_flag (acq_flag),
      .events   (fe_events),
      .dc_offset(dc_offset)
  );

  crz_equalizer #(
      .LANES(LANES)
  ) u_equalizer (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .fe   (fe),
      .dec  (dec),
      .eq   (eq),
      .taps (eq_taps)
  );

  crz_fdts #(
      .LANES(LANES)
  ) u_fdts (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .eq   (eq),
      .dec  (dec)
  );

  // Preamble acquisition from the samples ahead of the front end
  crz_loop_acq #(
      .LANES(LANES)
  ) u_loop_acq (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .adc      (adc),
      .next_data(next_samples),
      .acq_flag (acq_flag),
      .dec      (dec),
      .est      (est)
  );

  crz_loop_error #(
      .LANES(LANES)
  ) u_loop_error (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .dec  (dec),
      .acq  (acq),
      .est  (est),
      .err  (loop_err)
  );

  // Align the bank and retry mode of the next read gate with the samples
  logic [1:0] next_bank_q;
  crz_retry_e next_retry_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_bank_q  <= '0;
      next_retry_q <= '{RETRY_NORMAL, RETRY_NORMAL};
    end else begin
      next_bank_q[0]  <= zone.pending_valid ? ~zone.active_bank : zone.active_bank;
      next_bank_q[1]  <= next_bank_q[0];
      next_retry_q[0] <= zone.retry;
      next_retry_q[1] <= next_retry_q[0];
    end
  end

  crz_gain_loop u_gain_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .est         (est),
      .err         (loop_err),
      .sample_valid(adc.valid),
      .next_bank   (next_bank_q[1]),
      .next_retry  (next_retry_q[1]),
      .gain_code   (afe_gain_code)
  );

  crz_timing_loop #(
      .LANES(LANES)
  ) u_timing_loop (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .est       (est),
      .err       (loop_err),
      .phase_code(afe_phase_code),
      .freq      (freq)
  );

  crz_format #(
      .LANES(LANES)
  ) u_format (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (rd_gate_q),
      .dec               (dec),
      .acq               (acq),
      .frame             (live_frame),
      .mgr               (fmt_mgr),
      .release_bank_valid(zone.release_fmt),
      .release_bank      (zone.release_fmt_bank)
  );

  // Soft detectors: live and replay instances, or one shared instance

  if (SHARED_DETECTOR) begin : g_shared_detector
    crz_soft_detector #(
        .LANES (LANES),
        .LIVE  (1'b1),
        .REPLAY(1'b1)
    ) u_detector (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (cfg),
        .live      (live_frame),
        .replay    (replay_frame),
        .live_llr  (live_llr),
        .replay_llr(replay_llr)
    );
  end else begin : g_two_detectors
    crz_frame_if #(.LANES(LANES)) idle_live_frame (.clk(clk));
    crz_frame_if #(.LANES(LANES)) idle_replay_frame (.clk(clk));
    crz_llr_if #(.LANES(LANES)) unused_llr_live (.clk(clk));
    crz_llr_if #(.LANES(LANES)) unused_llr_replay (.clk(clk));

    // Tie off the input that each instance does not use
    assign idle_live_frame.valid      = 1'b0;
    assign idle_live_frame.first      = 1'b0;
    assign idle_live_frame.last       = 1'b0;
    assign idle_live_frame.y          = '0;
    assign idle_live_frame.erase      = '0;
    assign idle_live_frame.apriori    = '0;
    assign idle_live_frame.llr_slot   = '0;
    assign idle_live_frame.ctx        = '0;
    assign idle_replay_frame.valid    = 1'b0;
    assign idle_replay_frame.first    = 1'b0;
    assign idle_replay_frame.last     = 1'b0;
    assign idle_replay_frame.y        = '0;
    assign idle_replay_frame.erase    = '0;
    assign idle_replay_frame.apriori  = '0;
    assign idle_replay_frame.llr_slot = '0;
    assign idle_replay_frame.ctx      = '0;

    crz_soft_detector #(
        .LANES (LANES),
        .LIVE  (1'b1),
        .REPLAY(1'b0)
    ) u_live_detector (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (cfg),
        .live      (live_frame),
        .replay    (idle_replay_frame),
        .live_llr  (live_llr),
        .replay_llr(unused_llr_replay)
    );

    crz_soft_detector #(
        .LANES (LANES),
        .LIVE  (1'b0),
        .REPLAY(1'b1)
    ) u_replay_detector (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (cfg),
        .live      (idle_live_frame),
        .replay    (replay_frame),
        .live_llr  (unused_llr_live),
        .replay_llr(replay_llr)
    );
  end

  // Sector slots, decoding and output
  crz_sector_manager #(
      .LANES(LANES)
  ) u_sector_manager (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .fmt        (fmt_mgr),
      .frame      (live_frame),
      .live_llr   (live_llr),
      .replay_llr (replay_llr),
      .replay     (replay_frame),
      .job        (job),
      .llr_rd     (llr_rd),
      .ext        (ext),
      .desc       (sector_desc),
      .retain     (retain),
      .status_lost(rd_status_lost)
  );

  crz_ldpc_decoder u_decoder (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .job   (job),
      .llr_rd(llr_rd),
      .hd    (hd),
      .ext   (ext)
  );

  crz_read_output u_read_output (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .hd    (hd),
      .desc  (sector_desc),
      .rd    (rd_axis),
      .status(rd_status)
  );

  // Write path
  logic [LANES-1:0][PRECOMP_W-1:0] precomp_lanes;

  crz_write_path #(
      .LANES(LANES)
  ) u_write_path (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (wr_gate_q),
      .wr                (wr_axis),
      .wr_nrz            (wr_nrz),
      .wr_precomp        (precomp_lanes),
      .wr_enable         (wr_enable),
      .status            (wr_status),
      .release_bank_valid(zone.release_wr),
      .release_bank      (zone.release_wr_bank),
      .status_lost       (wr_status_lost)
  );

  assign wr_precomp = precomp_lanes;

  // Status stream
  crz_status_merge u_status_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_status(rd_status),
      .wr_status(wr_status),
      .out      (merged_status)
  );

endmodule
