// Read-path event trace

module crz_rd_trace
  import crz_pkg::*;
  import crz_tb_pkg::crz_tb_clock;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         alloc_ack,
    input logic                         alloc_ok,
    input logic          [         1:0] alloc_llr_slot,
    input logic                         replay_valid,
    input logic                         replay_ready,
    input logic                         replay_first,
    input logic                         replay_last,
    input logic          [         1:0] replay_llr_slot,
    input logic                         job_valid,
    input logic                         job_ready,
    input crz_dec_job_t                 job,
    input logic          [LLR_SLOTS-1:0] stop_slots,
    input logic                         done_valid,
    input crz_dec_done_t                done,
    input logic                         desc_valid,
    input logic                         desc_ready,
    input crz_desc_t                    desc,
    input logic                         free_valid,
    input logic                         free_slot,
    input logic                         rd_valid,
    input logic                         rd_ready,
    input logic                         rd_last,
    input logic                         status_valid,
    input logic                         status_ready,
    input crz_status_t                  status
);

  bit   enabled;
  logic stop_seen[LLR_SLOTS];
  logic replay_seen;
  logic rd_in_packet;

  initial begin
    enabled = $test$plusargs("trace_read");
    foreach (stop_seen[s]) stop_seen[s] = 1'b0;
    replay_seen  = 1'b0;
    rd_in_packet = 1'b0;
  end

  // Print the events of the sector manager, the decoder and the read output
  always @(posedge clk) begin
    if (enabled && rst_n) begin
      if (alloc_ack)
        $display("trace %0d: grant ok %0d llr slot %0d", crz_tb_clock(), alloc_ok,
                 alloc_llr_slot);

      if (replay_valid && replay_ready && replay_first && !replay_seen)
        $display("trace %0d: replay start llr slot %0d", crz_tb_clock(), replay_llr_slot);
      if (replay_valid && replay_ready) replay_seen = !replay_last;

      if (job_valid && job_ready)
        $display("trace %0d: job seq %0d llr slot %0d out slot %0d second %0d ext %0d cap %0d",
                 crz_tb_clock(), job.seq, job.llr_slot, job.out_slot, job.second,
                 job.write_ext, job.cap);
      for (int s = 0; s < int'(LLR_SLOTS); s++) begin
        if (stop_slots[s] && !stop_seen[s])
          $display("trace %0d: stop llr slot %0d", crz_tb_clock(), s);
        stop_seen[s] = stop_slots[s];
      end
      if (done_valid)
        $display("trace %0d: done llr slot %0d ok %0d iters %0d corrected %0d", crz_tb_clock(),
                 done.llr_slot, done.syndrome_ok, done.iters, done.corrected_bits);

      if (desc_valid && desc_ready)
        $display("trace %0d: output takes seq %0d data %0d slot %0d", crz_tb_clock(),
                 desc.seq, desc.has_data, desc.out_slot);
      if (free_valid)
        $display("trace %0d: output frees slot %0d", crz_tb_clock(), free_slot);

      if (rd_valid && rd_ready && !rd_in_packet)
        $display("trace %0d: first word", crz_tb_clock());
      if (rd_valid && rd_ready && rd_last)
        $display("trace %0d: last word", crz_tb_clock());
      if (rd_valid && rd_ready) rd_in_packet = !rd_last;

      if (status_valid && status_ready)
        $display("trace %0d: read status seq %0d", crz_tb_clock(), status.seq);
    end
  end

endmodule

bind crz_core crz_rd_trace read_trace (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_ack      (fmt_mgr.alloc_ack),
    .alloc_ok       (fmt_mgr.alloc_ok),
    .alloc_llr_slot (fmt_mgr.alloc_llr_slot),
    .replay_valid   (replay_frame.valid),
    .replay_ready   (replay_frame.ready),
    .replay_first   (replay_frame.first),
    .replay_last    (replay_frame.last),
    .replay_llr_slot(replay_frame.llr_slot),
    .job_valid      (job.req_valid),
    .job_ready      (job.req_ready),
    .job            (job.req),
    .stop_slots     (job.stop_slots),
    .done_valid     (job.done_valid),
    .done           (job.done),
    .desc_valid     (sector_desc.valid),
    .desc_ready     (sector_desc.ready),
    .desc           (sector_desc.desc),
    .free_valid     (sector_desc.free_valid),
    .free_slot      (sector_desc.free_slot),
    .rd_valid       (rd_axis.tvalid),
    .rd_ready       (rd_axis.tready),
    .rd_last        (rd_axis.tlast),
    .status_valid   (rd_status.valid),
    .status_ready   (rd_status.ready),
    .status         (rd_status.status)
);

// Erase pass trace

module crz_rd_erase_trace
  import crz_tb_pkg::crz_tb_clock;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic [1:0] start_slot,
    input logic       start_ap,
    input logic [4:0] start_count,
    input logic       done,
    input logic [1:0] slot,
    input logic       ap
);

  bit enabled;

  initial enabled = $test$plusargs("trace_read");

  // Print the start and the end of every pass
  always @(posedge clk) begin
    if (enabled && rst_n) begin
      if (start)
        $display("trace %0d: erase start llr slot %0d a-priori %0d ranges %0d", crz_tb_clock(),
                 start_slot, start_ap, start_count);
      if (done)
        $display("trace %0d: erase done llr slot %0d a-priori %0d", crz_tb_clock(), slot, ap);
    end
  end

endmodule

bind crz_manager_erase crz_rd_erase_trace erase_trace (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .start_slot (start_slot),
    .start_ap   (start_ap),
    .start_count(start_count),
    .done       (done),
    .slot       (slot),
    .ap         (ap)
);
