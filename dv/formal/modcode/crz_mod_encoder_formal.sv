// Modulation encoder stream proof

module crz_mod_encoder_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic [15:0] in_word
);

  localparam int unsigned CODE_W = 17;
  localparam int unsigned RUN_W = 5;
  localparam int unsigned LIMIT_MTR = 4;
  localparam int unsigned LIMIT_K = 14;
  localparam int unsigned LIMIT_I = 15;

  logic              out_valid;
  logic [CODE_W-1:0] out_code;

  crz_mod_encoder u_encoder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_word  (in_word),
      .out_valid(out_valid),
      .out_code (out_code)
  );

  // Start in reset
  logic first_clock = 1'b1;

  always_ff @(posedge clk) first_clock <= 1'b0;

  always_comb begin
    if (first_clock) assume (!rst_n);
  end

  // Stream run monitors, saturating
  logic [RUN_W-1:0] ones_q;
  logic [RUN_W-1:0] zeros_q;
  logic [RUN_W-1:0] even_q;
  logic [RUN_W-1:0] odd_q;
  logic             odd_word_q;
  logic [RUN_W-1:0] ones_run   [CODE_W+1];
  logic [RUN_W-1:0] zeros_run  [CODE_W+1];
  logic [RUN_W-1:0] even_run   [CODE_W+1];
  logic [RUN_W-1:0] odd_run    [CODE_W+1];
  logic             over_mtr;
  logic             over_k;
  logic             over_i;
  logic             at_mtr;
  logic             at_k;
  logic             at_i;

  function automatic logic [RUN_W-1:0] count(logic [RUN_W-1:0] run, logic hit);
    return !hit ? '0 : (&run) ? run : run + 1'b1;
  endfunction

  assign ones_run[0]  = ones_q;
  assign zeros_run[0] = zeros_q;
  assign even_run[0]  = even_q;
  assign odd_run[0]   = odd_q;

  for (genvar i = 0; i < CODE_W; i++) begin : g_bit
    logic code_bit;
    logic even_position;

    assign code_bit = out_code[CODE_W-1-i];
    assign even_position = ((i % 2) == 0) ^ odd_word_q;
    assign ones_run[i+1] = count(ones_run[i], code_bit);
    assign zeros_run[i+1] = count(zeros_run[i], !code_bit);
    assign even_run[i+1] = even_position ? count(even_run[i], !code_bit) : even_run[i];
    assign odd_run[i+1] = even_position ? odd_run[i] : count(odd_run[i], !code_bit);
  end

  always_comb begin
    over_mtr = 1'b0;
    over_k   = 1'b0;
    over_i   = 1'b0;
    at_mtr   = 1'b0;
    at_k     = 1'b0;
    at_i     = 1'b0;
    for (int i = 1; i <= CODE_W; i++) begin
      over_mtr |= ones_run[i] > RUN_W'(LIMIT_MTR);
      over_k |= zeros_run[i] > RUN_W'(LIMIT_K);
      over_i |= even_run[i] > RUN_W'(LIMIT_I) || odd_run[i] > RUN_W'(LIMIT_I);
      at_mtr |= ones_run[i] == RUN_W'(LIMIT_MTR);
      at_k |= zeros_run[i] == RUN_W'(LIMIT_K);
      at_i |= even_run[i] == RUN_W'(LIMIT_I) || odd_run[i] == RUN_W'(LIMIT_I);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ones_q     <= '0;
      zeros_q    <= '0;
      even_q     <= '0;
      odd_q      <= '0;
      odd_word_q <= 1'b0;
    end else if (out_valid) begin
      ones_q     <= ones_run[CODE_W];
      zeros_q    <= zeros_run[CODE_W];
      even_q     <= even_run[CODE_W];
      odd_q      <= odd_run[CODE_W];
      odd_word_q <= !odd_word_q;
    end
  end

  // Stream limits
  a_mtr :
  assert property (@(posedge clk) !(rst_n && out_valid) || !over_mtr);
  a_k :
  assert property (@(posedge clk) !(rst_n && out_valid) || !over_k);
  a_interleave :
  assert property (@(posedge clk) !(rst_n && out_valid) || !over_i);

  // Show that each limit is reached
  c_mtr :
  cover property (@(posedge clk) rst_n && out_valid && at_mtr);
  c_k :
  cover property (@(posedge clk) rst_n && out_valid && at_k);
  c_interleave :
  cover property (@(posedge clk) rst_n && out_valid && at_i);

endmodule
