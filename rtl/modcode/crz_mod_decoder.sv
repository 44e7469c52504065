// Rate-16/17 modulation decoder

module crz_mod_decoder
  import crz_pkg::MOD_IN_W;
  import crz_pkg::MOD_OUT_W;
  import crz_mod_pkg::MOD_COUNT_W;
  import crz_mod_count_pkg::MOD_ZERO_COUNT;
  import crz_mod_pkg::MOD_STATE_START;
  import crz_mod_pkg::crz_mod_state_t;
  import crz_mod_pkg::mod_next;
  import crz_mod_pkg::mod_allow;
  import crz_mod_pkg::mod_accept;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [MOD_OUT_W-1:0] in_code,
    output logic                 out_valid,
    output logic [ MOD_IN_W-1:0] out_word
);

  // Stage p holds the rank of bits 0..p-1
  logic                             stage_valid[MOD_OUT_W+1];
  logic           [  MOD_OUT_W-1:0] stage_code [MOD_OUT_W+1];
  logic           [MOD_COUNT_W-1:0] stage_rank [MOD_OUT_W+1];
  logic                             stage_bad  [MOD_OUT_W+1];
  crz_mod_state_t                   stage_state[MOD_OUT_W+1];

  assign stage_valid[0] = in_valid;
  assign stage_code[0]  = in_code;
  assign stage_rank[0]  = '0;
  assign stage_bad[0]   = 1'b0;
  assign stage_state[0] = MOD_STATE_START;

  for (genvar p = 0; p < MOD_OUT_W; p++) begin : g_stage
    logic                   code_bit;
    logic [MOD_COUNT_W-1:0] zero_count;

    assign code_bit   = stage_code[p][MOD_OUT_W-1-p];
    assign zero_count = MOD_ZERO_COUNT[p][stage_state[p]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[p+1] <= 1'b0;
      end else begin
        stage_valid[p+1] <= stage_valid[p];
      end
    end

    // Add the zero-branch words skipped by a one
    always_ff @(posedge clk) begin
      stage_code[p+1]  <= stage_code[p];
      stage_rank[p+1]  <= stage_rank[p] + (code_bit ? zero_count : '0);
      stage_bad[p+1]   <= stage_bad[p] | !mod_allow(p, stage_state[p].run, code_bit);
      stage_state[p+1] <= mod_next(p, stage_state[p], code_bit);
    end
  end

  // Map a word outside the codeword set to zero
  logic codeword;

  assign codeword = !stage_bad[MOD_OUT_W] && mod_accept(
      stage_state[MOD_OUT_W]
  ) && !stage_rank[MOD_OUT_W][MOD_COUNT_W-1];

  assign out_valid = stage_valid[MOD_OUT_W];
  assign out_word = codeword ? stage_rank[MOD_OUT_W][MOD_IN_W-1:0] : '0;

endmodule
