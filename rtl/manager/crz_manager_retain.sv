// Retained slot and re-decode commands

module crz_manager_retain (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  chan_rst,
           crz_cfg_if.unit                                        cfg,
           crz_retain_if.mgr                                      retain,
    input  logic                                                  keep,
    input  logic                      [                      1:0] keep_sample,
    input  logic                      [       crz_pkg::SEQ_W-1:0] keep_seq,
    input  logic                      [                     13:0] keep_erased,
    input  logic                      [                      4:0] keep_range_count,
    input  crz_pkg::crz_erase_range_t [crz_pkg::ERASE_RANGES-1:0] keep_ranges,
    input  logic                                                  running,
    input  logic                                                  result,
    input  crz_pkg::crz_desc_t                                    result_desc,
    input  logic                                                  push_taken,
    output logic                                                  retained_valid,
    output logic                      [                      1:0] retained_sample,
    output logic                      [                     13:0] retained_erased,
    output logic                      [                      4:0] retained_range_count,
    output crz_pkg::crz_erase_range_t [crz_pkg::ERASE_RANGES-1:0] retained_ranges,
    output logic                                                  accepted,
    output logic                                                  abandon,
    output logic                                                  release_now,
    output crz_pkg::crz_ctx_t                                     ctx,
    output logic                                                  push,
    output crz_pkg::crz_desc_t                                    push_desc,
    output logic                                                  drop,
    output logic                                                  drop_slot
);
  import crz_pkg::*;

  logic             accept;
  logic [SEQ_W-1:0] retained_seq;

  // Accept a command only when allowed, retained, matching and idle
  assign accept = retain.redecode_cmd && cfg.glb.redecode_allowed && retained_valid &&
      retain.redecode_seq == retained_seq && !accepted;
  assign release_now = retain.release_cmd && !keep;
  assign drop = abandon && !running && push;
  assign drop_slot = push_desc.out_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      retained_valid <= 1'b0;
      retained_sample <= '0;
      retained_seq <= '0;
      retained_erased <= '0;
      retained_range_count <= '0;
      retained_ranges <= '0;
      accepted <= 1'b0;
      abandon <= 1'b0;
      ctx <= '0;
      push <= 1'b0;
      push_desc <= '0;
    end else begin

      // Keep the samples of a failed sector
      if (keep) begin
        retained_valid <= 1'b1;
        retained_sample <= keep_sample;
        retained_seq <= keep_seq;
        retained_erased <= keep_erased;
        retained_range_count <= keep_range_count;
        retained_ranges <= keep_ranges;
      end

      // Copy the context of an accepted re-decode
      if (accept) begin
        accepted <= 1'b1;
        abandon <= 1'b0;
        ctx.seq <= retained_seq;
        ctx.zone <= retain.redecode_zone;
        ctx.retry <= retain.redecode_retry;
        ctx.target <= cfg.bank[retain.redecode_bank].target;
        ctx.sd <= cfg.bank[retain.redecode_bank].sd;
        ctx.dec <= cfg.bank[retain.redecode_bank].dec;
      end

      // Hold the result until the queue takes it
      if (result) begin
        push <= 1'b1;
        push_desc <= result_desc;
      end
      if (push_taken) begin
        push <= 1'b0;
        accepted <= 1'b0;
      end

      // Release the samples, after abandoning a re-decode
      if (release_now) begin
        if (accepted) abandon <= 1'b1;
        else retained_valid <= 1'b0;
      end
      if (abandon && !running) begin
        abandon <= 1'b0;
        accepted <= 1'b0;
        retained_valid <= 1'b0;
        push <= 1'b0;
      end
    end
  end

  // Report the retained slot
  assign retain.retained = retained_valid;
  assign retain.retained_seq = retained_seq;
  assign retain.busy = accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) retain.refused <= 1'b0;
    else retain.refused <= retain.redecode_cmd && !(accept && !chan_rst);
  end

endmodule
