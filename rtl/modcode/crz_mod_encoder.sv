// Rate-16/17 modulation encoder

module crz_mod_encoder
  import crz_pkg::MOD_IN_W;
  import crz_pkg::MOD_OUT_W;
  import crz_mod_pkg::MOD_COUNT_W;
  import crz_mod_count_pkg::MOD_ZERO_COUNT;
  import crz_mod_pkg::MOD_STATE_START;
  import crz_mod_pkg::crz_mod_state_t;
  import crz_mod_pkg::mod_next;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [ MOD_IN_W-1:0] in_word,
    output logic                 out_valid,
    output logic [MOD_OUT_W-1:0] out_code
);

  // Stage p holds the word after bits 0..p-1 are decided
  logic                           stage_valid[MOD_OUT_W+1];
  logic           [ MOD_IN_W-1:0] stage_rest [MOD_OUT_W+1];
  logic           [MOD_OUT_W-1:0] stage_code [MOD_OUT_W+1];
  crz_mod_state_t                 stage_state[MOD_OUT_W+1];

  assign stage_valid[0] = in_valid;
  assign stage_rest[0]  = in_word;
  assign stage_code[0]  = '0;
  assign stage_state[0] = MOD_STATE_START;

  for (genvar p = 0; p < MOD_OUT_W; p++) begin : g_stage
    logic [MOD_COUNT_W-1:0] zero_count;
    logic [MOD_COUNT_W-1:0] difference;
    logic                   code_bit;

    // Compare the rank with the words that follow a zero
    assign zero_count = MOD_ZERO_COUNT[p][stage_state[p]];
    assign difference = {1'b0, stage_rest[p]} - zero_count;
    assign code_bit   = !difference[MOD_COUNT_W-1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[p+1] <= 1'b0;
      end else begin
        stage_valid[p+1] <= stage_valid[p];
      end
    end

    // Take the one branch past the zero-branch words
    always_ff @(posedge clk) begin
      stage_rest[p+1]  <= code_bit ? difference[MOD_IN_W-1:0] : stage_rest[p];
      stage_code[p+1]  <= stage_code[p] | (MOD_OUT_W'(code_bit) << (MOD_OUT_W - 1 - p));
      stage_state[p+1] <= mod_next(p, stage_state[p], code_bit);
    end
  end

  assign out_valid = stage_valid[MOD_OUT_W];
  assign out_code  = stage_code[MOD_OUT_W];

endmodule
