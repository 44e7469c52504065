// Modulation encoder checker

module crz_mod_encoder_checker
  import crz_pkg::MOD_IN_W;
  import crz_pkg::MOD_OUT_W;
  import crz_mod_pkg::MOD_LIMIT_MTR;
  import crz_mod_pkg::MOD_LIMIT_K;
  import crz_mod_pkg::MOD_LIMIT_I;
  import crz_mod_pkg::MOD_ENC_LATENCY;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic [ MOD_IN_W-1:0] in_word,
    input logic                 out_valid,
    input logic [MOD_OUT_W-1:0] out_code
);

  localparam int unsigned RUN_W = 5;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  typedef struct packed {
    logic [RUN_W-1:0] ones;
    logic [RUN_W-1:0] zeros;
    logic [RUN_W-1:0] even_zeros;
    logic [RUN_W-1:0] odd_zeros;
    logic             odd_word;
  } run_state_t;

  run_state_t             runs_q;
  run_state_t             runs_next;
  logic       [RUN_W-1:0] worst_ones;
  logic       [RUN_W-1:0] worst_zeros;
  logic       [RUN_W-1:0] worst_interleave;

  function automatic logic [RUN_W-1:0] extend(logic [RUN_W-1:0] run, logic hit);
    if (!hit) return '0;
    return (run == RUN_MAX) ? run : run + 1'b1;
  endfunction

  // Run the stream counters over one word, bit 16 first
  always_comb begin
    runs_next        = runs_q;
    worst_ones       = '0;
    worst_zeros      = '0;
    worst_interleave = '0;
    for (int i = 0; i < MOD_OUT_W; i++) begin
      logic code_bit;
      logic even_position;
      code_bit = out_code[MOD_OUT_W-1-i];
      even_position = (i % 2 == 0) ^ runs_q.odd_word;
      runs_next.ones = extend(runs_next.ones, code_bit);
      runs_next.zeros = extend(runs_next.zeros, !code_bit);
      if (even_position) runs_next.even_zeros = extend(runs_next.even_zeros, !code_bit);
      else runs_next.odd_zeros = extend(runs_next.odd_zeros, !code_bit);
      if (runs_next.ones > worst_ones) worst_ones = runs_next.ones;
      if (runs_next.zeros > worst_zeros) worst_zeros = runs_next.zeros;
      if (runs_next.even_zeros > worst_interleave) worst_interleave = runs_next.even_zeros;
      if (runs_next.odd_zeros > worst_interleave) worst_interleave = runs_next.odd_zeros;
    end
    runs_next.odd_word = !runs_q.odd_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      runs_q <= '0;
    end else if (out_valid) begin
      runs_q <= runs_next;
    end
  end

  // Stream limits across codeword boundaries
  a_mtr :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> worst_ones <= RUN_W'(MOD_LIMIT_MTR))
  else $error("modulation stream MTR run %0d", worst_ones);

  a_k :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> worst_zeros <= RUN_W'(MOD_LIMIT_K))
  else $error("modulation stream k run %0d", worst_zeros);

  a_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> worst_interleave <= RUN_W'(MOD_LIMIT_I))
  else $error("modulation stream I run %0d", worst_interleave);

  // Fixed latency, one word per clock
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##MOD_ENC_LATENCY out_valid);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##MOD_ENC_LATENCY !out_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_code));

  logic unused_word;
  assign unused_word = ^in_word;

endmodule

`ifndef SYNTHESIS
bind crz_mod_encoder crz_mod_encoder_checker u_checker (.*);
`endif
