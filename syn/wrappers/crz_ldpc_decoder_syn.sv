// LDPC decoder with flat ports for block layout

module crz_ldpc_decoder_syn
  import crz_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      chan_rst,
    input  logic                                      job_req_valid,
    output logic                                      job_req_ready,
    input  crz_dec_job_t                              job_req,
    input  logic                                      job_stop,
    input  logic          [ LLR_SLOTS-1:0]            job_stop_slots,
    output logic                                      job_done_valid,
    output crz_dec_done_t                             job_done,
    output logic                                      llr_rd_en,
    output logic          [           1:0]            llr_rd_slot,
    output logic          [LDPC_COL_W-1:0]            llr_rd_col,
    input  logic          [         Z-1:0][LLR_W-1:0] llr_rd_data,
    output logic                                      hd_valid,
    output logic                                      hd_slot,
    output logic          [LDPC_COL_W-1:0]            hd_col,
    output logic          [         Z-1:0]            hd_data,
    output logic                                      ext_valid,
    output logic                                      ext_slot,
    output logic          [LDPC_COL_W-1:0]            ext_col,
    output logic          [         Z-1:0][LLR_W-1:0] ext_data
);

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

  // Flatten the interfaces
  assign cfg.chan_rst = chan_rst;
  assign job.req_valid = job_req_valid;
  assign job_req_ready = job.req_ready;
  assign job.req = job_req;
  assign job.stop = job_stop;
  assign job.stop_slots = job_stop_slots;
  assign job_done_valid = job.done_valid;
  assign job_done = job.done;
  assign llr_rd_en = llr_rd.en;
  assign llr_rd_slot = llr_rd.slot;
  assign llr_rd_col = llr_rd.col;
  assign llr_rd.data = llr_rd_data;
  assign hd_valid = hd.valid;
  assign hd_slot = hd.slot;
  assign hd_col = hd.col;
  assign hd_data = hd.data;
  assign ext_valid = ext.valid;
  assign ext_slot = ext.slot;
  assign ext_col = ext.col;
  assign ext_data = ext.data;

  crz_ldpc_decoder #(
      .Z(Z)
  ) u_decoder (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .job   (job),
      .llr_rd(llr_rd),
      .hd    (hd),
      .ext   (ext)
  );

endmodule
