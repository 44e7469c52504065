// Sector status and descriptor queue

module crz_manager_status
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    crz_desc_if.mgr desc,
    input logic rec_valid,
    input logic [SEQ_W-1:0] rec_seq,
    input logic [ZONE_W-1:0] rec_zone,
    input crz_result_e rec_result,
    input logic rec_captured,
    input logic rec_has_data,
    input logic [1:0] capture_count,
    input logic finish,
    input logic [1:0] finish_slot,
    input logic finish_ok,
    input logic [ITER_W-1:0] finish_iters,
    input logic [15:0] finish_corrected,
    input logic finish_data,
    input logic finish_second,
    input logic finish_retain,
    input logic [SLOTS-1:0][DESC_W-1:0] sector_desc,
    input crz_ctx_t [SLOTS-1:0] sector_ctx,
    input logic [SLOTS-1:0] sector_out,
    input logic [SLOTS-1:0][13:0] sector_erased,
    input logic [1:0] done_slot,
    input logic done_ok,
    input logic [ITER_W-1:0] done_iters,
    input logic [15:0] done_corrected,
    input logic redecode_push,
    input logic redecode_abandon,
    input crz_desc_t redecode_desc,
    output logic redecode_push_taken,
    output crz_desc_t redecode_fill_desc,
    output logic [DESC_W-1:0] desc_push_index,
    output logic rec_dropped,
    output logic status_lost
);

  logic desc_push;
  logic desc_full;
  logic desc_drop;
  logic desc_push_complete;
  crz_desc_t desc_push_value;
  logic desc_fill;
  logic [DESC_W-1:0] desc_fill_index;
  crz_desc_t desc_fill_value;

  // Push a finished re-decode in a clock without a record
  assign redecode_push_taken = redecode_push && !rec_valid && !desc_full && !redecode_abandon;

  // Build descriptors
  always_comb begin
    desc_push = rec_valid;
    desc_push_complete = !(rec_captured && rec_has_data && capture_count != '0);
    desc_push_value = '0;
    desc_push_value.seq = rec_seq;
    desc_push_value.zone = rec_zone;
    desc_push_value.result = rec_result;

    // Abort a captured record that has no grant to pair with
    if (rec_captured && capture_count == '0) desc_push_value.result = RESULT_ABORTED;

    if (redecode_push_taken) begin
      desc_push = 1'b1;
      desc_push_complete = 1'b1;
      desc_push_value = redecode_desc;
    end

    desc_fill = finish;
    desc_fill_index = sector_desc[finish_slot];
    desc_fill_value = '0;
    desc_fill_value.seq = sector_ctx[finish_slot].seq;
    desc_fill_value.zone = sector_ctx[finish_slot].zone;
    desc_fill_value.has_data = finish_data;
    desc_fill_value.out_slot = finish_data && sector_out[finish_slot];
    desc_fill_value.result = finish_ok ? RESULT_GOOD : RESULT_UNCORRECTABLE;
    desc_fill_value.syndrome_ok = finish_ok;
    desc_fill_value.global_iters = !finish_data ? 2'd0 : (finish_second ? 2'd2 : 2'd1);
    desc_fill_value.local_iters = finish_iters;
    desc_fill_value.erased_bits = sector_erased[finish_slot];
    desc_fill_value.corrected_bits = finish_corrected;
    desc_fill_value.retained = finish_retain;
  end

  // Describe the result of a re-decode job
  always_comb begin
    redecode_fill_desc = '0;
    redecode_fill_desc.seq = sector_ctx[done_slot].seq;
    redecode_fill_desc.zone = sector_ctx[done_slot].zone;
    redecode_fill_desc.has_data = 1'b1;
    redecode_fill_desc.out_slot = sector_out[done_slot];
    redecode_fill_desc.result = done_ok ? RESULT_GOOD : RESULT_UNCORRECTABLE;
    redecode_fill_desc.syndrome_ok = done_ok;
    redecode_fill_desc.global_iters = 2'd1;
    redecode_fill_desc.local_iters = done_iters;
    redecode_fill_desc.erased_bits = sector_erased[done_slot];
    redecode_fill_desc.corrected_bits = done_corrected;
    redecode_fill_desc.retained = 1'b1;
  end

  // Drop a record that finds the queue full, with its sector
  assign rec_dropped = desc_drop;

  // Report the drop one clock later, also across a soft reset
  always_ff @(posedge clk) begin
    if (!rst_n) status_lost <= 1'b0;
    else status_lost <= desc_drop;
  end

  crz_manager_desc #(
      .ENTRIES(DESC_ENTRIES)
  ) u_desc (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (chan_rst),
      .push         (desc_push),
      .push_complete(desc_push_complete),
      .push_desc    (desc_push_value),
      .push_index   (desc_push_index),
      .full         (desc_full),
      .drop         (desc_drop),
      .fill         (desc_fill),
      .fill_index   (desc_fill_index),
      .fill_desc    (desc_fill_value),
      .out_valid    (desc.valid),
      .out_desc     (desc.desc),
      .out_ready    (desc.ready)
  );

endmodule
