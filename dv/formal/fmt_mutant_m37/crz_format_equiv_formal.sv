// Format unit against its planted fault

module crz_format_equiv_formal
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              chan_rst,
    input crz_zone_t                         bank              [2],
    input crz_global_t                       glb,
    input logic                              gate_gate,
    input logic                              gate_start,
    input logic                              gate_ignore,
    input crz_result_e                       gate_ignore_result,
    input crz_tag_t                          gate_tag,
    input logic        [SEQ_W-1:0]           gate_seq,
    input logic                              dec_valid,
    input logic        [LANES-1:0]           dec_x,
    input logic        [LANES-1:0][EQ_W-1:0] dec_y,
    input logic        [LANES-1:0]           dec_erase,
    input crz_tag_t                          dec_tag,
    input logic                              frame_ready,
    input logic                              alloc_ack,
    input logic                              alloc_ok,
    input logic        [      1:0]           alloc_llr_slot
);

  localparam int unsigned FRAME_DELAY = (288 + LANES - 1) / LANES + 12;
  localparam int unsigned DEPTH = FRAME_DELAY - 4;

  logic initialized = 1'b0;
  logic release_valid_gold;
  logic release_bank_gold;
  logic release_valid_mutant;
  logic release_bank_mutant;

  crz_cfg_if cfg (.clk(clk));
  crz_gate_if gate (.clk(clk));
  crz_decision_if #(.LANES(LANES)) dec (.clk(clk));
  crz_acq_if acq_gold (.clk(clk));
  crz_acq_if acq_mutant (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame_gold (.clk(clk));
  crz_frame_if #(.LANES(LANES)) frame_mutant (.clk(clk));
  crz_fmt_mgr_if mgr_gold (.clk(clk));
  crz_fmt_mgr_if mgr_mutant (.clk(clk));

  // Drive both copies from the same inputs
  assign cfg.bank[0] = bank[0];
  assign cfg.bank[1] = bank[1];
  assign cfg.glb = glb;
  assign cfg.chan_rst = chan_rst;
  assign gate.gate = gate_gate;
  assign gate.start = gate_start;
  assign gate.ignore = gate_ignore;
  assign gate.ignore_result = gate_ignore_result;
  assign gate.tag = gate_tag;
  assign gate.seq = gate_seq;
  assign dec.valid = dec_valid;
  assign dec.x = dec_x;
  assign dec.y = dec_y;
  assign dec.erase = dec_erase;
  assign dec.tag = dec_tag;
  assign frame_gold.ready = frame_ready;
  assign frame_mutant.ready = frame_ready;
  assign mgr_gold.alloc_ack = alloc_ack;
  assign mgr_gold.alloc_ok = alloc_ok;
  assign mgr_gold.alloc_llr_slot = alloc_llr_slot;
  assign mgr_mutant.alloc_ack = alloc_ack;
  assign mgr_mutant.alloc_ok = alloc_ok;
  assign mgr_mutant.alloc_llr_slot = alloc_llr_slot;

  crz_format #(
      .LANES(LANES)
  ) u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (gate),
      .dec               (dec),
      .acq               (acq_gold),
      .frame             (frame_gold),
      .mgr               (mgr_gold),
      .release_bank_valid(release_valid_gold),
      .release_bank      (release_bank_gold)
  );

  crz_format_mutant #(
      .LANES(LANES)
  ) u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .gate              (gate),
      .dec               (dec),
      .acq               (acq_mutant),
      .frame             (frame_mutant),
      .mgr               (mgr_mutant),
      .release_bank_valid(release_valid_mutant),
      .release_bank      (release_bank_mutant)
  );

  // Start both copies from one hard reset
  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // Give both copies the same unknown ring contents, because the ring has no reset and the two
  // copies stand for one chip with and without the fault.
  for (genvar word = 0; word < DEPTH; word++) begin : g_ring
    always_comb begin
      if (!initialized) begin
        assume (u_gold.u_frame.u_ring.g_flop.mem[word] == u_mutant.u_frame.u_ring.g_flop.mem[word]);
      end
    end
  end

  // Match the ring write of the reset clock, whose address and data come from before reset
  always_comb begin
    if (!initialized) begin
      assume (u_gold.u_frame.u_ring.rdata == u_mutant.u_frame.u_ring.rdata);
      assume (u_gold.u_frame.ring_addr == u_mutant.u_frame.ring_addr);
      assume (u_gold.s1_valid == u_mutant.s1_valid);
      assume (u_gold.s1_erase == u_mutant.s1_erase);
      assume (u_gold.s1_y == u_mutant.s1_y);
    end
  end

  // Compare every output from the first reset clock on
  always_comb begin
    if (initialized) begin
      assert (release_valid_gold == release_valid_mutant);
      assert (release_bank_gold == release_bank_mutant);
      assert (acq_gold.preamble == acq_mutant.preamble);
      assert (acq_gold.sync == acq_mutant.sync);
      assert (acq_gold.sector_end == acq_mutant.sector_end);
      assert (frame_gold.valid == frame_mutant.valid);
      assert (frame_gold.first == frame_mutant.first);
      assert (frame_gold.last == frame_mutant.last);
      assert (frame_gold.y == frame_mutant.y);
      assert (frame_gold.erase == frame_mutant.erase);
      assert (frame_gold.apriori == frame_mutant.apriori);
      assert (frame_gold.llr_slot == frame_mutant.llr_slot);
      assert (frame_gold.ctx == frame_mutant.ctx);
      assert (mgr_gold.alloc_req == mgr_mutant.alloc_req);
      assert (mgr_gold.rec_valid == mgr_mutant.rec_valid);
      assert (mgr_gold.rec_seq == mgr_mutant.rec_seq);
      assert (mgr_gold.rec_zone == mgr_mutant.rec_zone);
      assert (mgr_gold.rec_result == mgr_mutant.rec_result);
      assert (mgr_gold.rec_captured == mgr_mutant.rec_captured);
      assert (mgr_gold.rec_has_data == mgr_mutant.rec_has_data);
      assert (mgr_gold.rec_erased_bits == mgr_mutant.rec_erased_bits);
      assert (mgr_gold.rec_range_count == mgr_mutant.rec_range_count);
      assert (mgr_gold.rec_ranges == mgr_mutant.rec_ranges);
    end
  end

endmodule
