// Slot table checker

module crz_manager_slots_checker
  import crz_pkg::*;
  import crz_manager_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic alloc_req,
    input logic alloc_ack,
    input logic [crz_manager_pkg::TIME_W-1:0] now,
    input logic [SLOTS-1:0][crz_manager_pkg::TIME_W-1:0] sector_stop,
    input logic [SLOTS-1:0][SLOTS-1:0] stop_before,
    input logic [SLOTS-1:0][crz_manager_pkg::TIME_W-1:0] sector_left,
    input crz_pkg::crz_ctx_t [SLOTS-1:0] sector_ctx,
    input logic [SLOTS-1:0][crz_manager_pkg::MARGIN_W-1:0] sector_need,
    input logic grant,
    input logic [1:0] free_llr,
    input logic [1:0] free_sample,
    input logic redecode_start,
    input logic [SLOTS-1:0] sector_busy,
    input logic [SLOTS-1:0] is_redecode,
    input logic [SLOTS-1:0] sector_discard,
    input logic [SLOTS-1:0] sector_full,
    input logic [SLOTS-1:0] sector_expired,
    input logic [SLOTS-1:0][1:0] sector_sample,
    input logic [crz_pkg::SAMPLE_SLOTS-1:0] sample_busy,
    input logic retained_valid,
    input logic [1:0] retained_sample,
    input logic [SLOTS-1:0] sector_has_out,
    input logic [SLOTS-1:0] sector_out,
    input logic [crz_pkg::OUTPUT_SLOTS-1:0] out_busy,
    input logic [SLOTS-1:0] sector_has_ap,
    input logic [SLOTS-1:0] sector_ap,
    input logic [crz_pkg::APRIORI_SLOTS-1:0] ap_busy,
    input logic [SLOTS-1:0][crz_manager_pkg::ORDER_W-1:0] sector_order,
    input logic finish,
    input logic [1:0] finish_slot,
    input logic done_redecode,
    input logic [1:0] done_slot,
    input logic rec_valid,
    input logic rec_captured,
    input logic rec_has_data,
    input logic rec_dropped,
    input logic [1:0] capture_count,
    input logic [1:0] capture_head
);

  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] live_q;
  logic [SLOTS-1:0] sample_holder;
  logic [SLOTS-1:0] closed;
  logic [SLOTS-1:0][2:0] capture_tag;
  logic [2:0] grant_count;
  logic [2:0] pair_count;
  logic [SLOTS-1:0][9:0] late;
  logic [OUTPUT_SLOTS-1:0] out_final;
  logic pair;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst); a_alloc_ack :
  assert property (alloc_req |=> alloc_ack)
  else $error("slot request without acknowledge");

  // Ghost owners
  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      live[s] = sector_busy[s] && !is_redecode[s];
      sample_holder[s] = live[s] && !sector_discard[s];
    end
    pair = rec_valid && rec_captured && capture_count != '0;
  end

  // Count grants, record pairings and clocks past each stop time
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      live_q <= '0;
      closed <= '0;
      capture_tag <= '0;
      grant_count <= '0;
      pair_count <= '0;
      late <= '0;
      out_final <= '0;
    end else begin
      live_q <= live;
      if (finish) closed[finish_slot] <= 1'b1;
      if (pair && !(rec_has_data && !rec_dropped)) closed[capture_head] <= 1'b1;
      if (pair) pair_count <= pair_count + 3'd1;
      if (grant) begin
        closed[free_llr] <= 1'b0;
        capture_tag[free_llr] <= grant_count;
        grant_count <= grant_count + 3'd1;
      end
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (live[s] && sector_expired[s]) begin
          if (late[s] != '1) late[s] <= late[s] + 10'd1;
        end else begin
          late[s] <= '0;
        end
      end
      for (int o = 0; o < int'(OUTPUT_SLOTS); o++) begin
        if (!out_busy[o]) out_final[o] <= 1'b0;
      end
      if (finish && sector_has_out[finish_slot]) out_final[sector_out[finish_slot]] <= 1'b1;
      if (done_redecode) out_final[sector_out[done_slot]] <= 1'b1;
    end
  end

  // Take only free slots
  a_grant_llr_free :
  assert property (grant |-> !sector_busy[free_llr])
  else $error("slot request granted an LLR slot that is held");

  a_grant_sample_free :
  assert property (grant |-> !sample_busy[free_sample] &&
                   !(retained_valid && retained_sample == free_sample))
  else $error("slot request granted a sample slot that is held");

  a_redecode_llr_free :
  assert property (redecode_start |-> !sector_busy[free_llr])
  else $error("re-decode took an LLR slot that is held");

  for (genvar i = 0; i < int'(SLOTS); i++) begin : g_slot

    // Registered look-ahead of the scheduler
    a_left :
    assert property (sector_left[i] == TIME_W'(sector_stop[i] - now))
    else $error("clocks left in slot %0d differ from its stop time", i);

    a_need :
    assert property (sector_need[i] == first_need(
        sector_ctx[i].retry, sector_ctx[i].dec.cap_first, sector_ctx[i].dec.cap_first_ext, LANES
    ))
    else $error("first-pass need of slot %0d differs from its context", i);

    // Keep one owner per slot of every kind
    a_sample_held :
    assert property (sample_holder[i] |-> sample_busy[sector_sample[i]] &&
                     !(retained_valid && retained_sample == sector_sample[i]))
    else $error("sector in slot %0d holds a sample slot that is free or retained", i);

    a_out_held :
    assert property (live[i] && sector_has_out[i] |->
                     out_busy[sector_out[i]] && !out_final[sector_out[i]])
    else $error("sector in slot %0d holds an output slot that is free or read out", i);

    a_ap_held :
    assert property (sector_busy[i] && sector_has_ap[i] |-> ap_busy[sector_ap[i]])
    else $error("sector in slot %0d holds an a-priori slot that is free", i);

    // Close every captured sector once, and free its slot only after that
    a_close_once :
    assert property (finish && finish_slot == 2'(i) |-> live[i] && !closed[i])
    else $error("sector in slot %0d closed twice or without a capture", i);

    a_free_closed :
    assert property (live_q[i] && !sector_busy[i] |-> closed[i])
    else $error("slot %0d freed before its sector was closed", i);

    a_discard_freed :
    assert property (!(live[i] && sector_discard[i] && sector_full[i]))
    else $error("slot %0d still held by a discarded sector whose LLRs are stored", i);

    // Free the slot by the deadline
    a_free_by_deadline :
    assert property (late[i] < 10'(STOP_MARGIN))
    else $error("sector in slot %0d held its LLR slot past its deadline", i);

    for (genvar j = 0; j < int'(SLOTS); j++) begin : g_pair
      a_stop_before :
      assert property (stop_before[i][j] == ($signed(TIME_W'(sector_stop[i] - sector_stop[j])) < 0))
      else $error("stop-time order of slots %0d and %0d is stale", i, j);

      if (i != j) begin : g_other
        a_sample_owner :
        assert property (sample_holder[i] && sample_holder[j] |->
                         sector_sample[i] != sector_sample[j])
        else $error("slots %0d and %0d share a sample slot", i, j);

        a_out_owner :
        assert property (sector_busy[i] && sector_has_out[i] && sector_busy[j] &&
                         sector_has_out[j] |-> sector_out[i] != sector_out[j])
        else $error("slots %0d and %0d share an output slot", i, j);

        a_ap_owner :
        assert property (sector_busy[i] && sector_has_ap[i] && sector_busy[j] &&
                         sector_has_ap[j] |-> sector_ap[i] != sector_ap[j])
        else $error("slots %0d and %0d share an a-priori slot", i, j);

        a_capture_order :
        assert property (live[i] && live[j] |->
                         capture_tag[i] - capture_tag[j] == 3'(sector_order[i] - sector_order[j]))
        else $error("capture order of slots %0d and %0d is lost", i, j);
      end
    end
  end

  // Pair records with grants in capture order
  a_record_order :
  assert property (pair |-> capture_tag[capture_head] == pair_count)
  else $error("record paired with a grant out of capture order");

endmodule

`ifndef SYNTHESIS
bind crz_manager_slots crz_manager_slots_checker #(
    .LANES(LANES),
    .SLOTS(SLOTS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .chan_rst       (chan_rst),
    .alloc_req      (fmt.alloc_req),
    .alloc_ack      (fmt.alloc_ack),
    .now            (now),
    .sector_stop    (sector_stop),
    .stop_before    (sector_table.stop_before),
    .sector_left    (sector_table.sector_left),
    .sector_ctx     (sector_table.sector_ctx),
    .sector_need    (sector_table.sector_need),
    .grant          (sector_table.grant),
    .free_llr       (sector_table.free_llr),
    .free_sample    (free_sample),
    .redecode_start (sector_table.redecode_start),
    .sector_busy    (sector_table.sector_busy),
    .is_redecode    (sector_table.is_redecode),
    .sector_discard (sector_table.sector_discard),
    .sector_full    (sector_table.sector_full),
    .sector_expired (sector_table.sector_expired),
    .sector_sample  (sector_sample),
    .sample_busy    (sample_busy),
    .retained_valid (retained_valid),
    .retained_sample(retained_sample),
    .sector_has_out (sector_table.sector_has_out),
    .sector_out     (sector_table.sector_out),
    .out_busy       (sector_table.out_busy),
    .sector_has_ap  (sector_table.sector_has_ap),
    .sector_ap      (sector_ap),
    .ap_busy        (sector_table.ap_busy),
    .sector_order   (sector_table.sector_order),
    .finish         (sector_table.finish),
    .finish_slot    (sector_table.finish_slot),
    .done_redecode  (sector_table.done_redecode),
    .done_slot      (sector_table.done_slot),
    .rec_valid      (fmt.rec_valid),
    .rec_captured   (fmt.rec_captured),
    .rec_has_data   (fmt.rec_has_data),
    .rec_dropped    (rec_dropped),
    .capture_count  (capture_count),
    .capture_head   (capture_slot[0])
);
`endif
