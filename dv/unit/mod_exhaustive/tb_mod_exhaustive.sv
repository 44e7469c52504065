// Modulation code exhaustive test

module tb_mod_exhaustive;

  localparam int unsigned IN_W = 16;
  localparam int unsigned OUT_W = 17;
  localparam int unsigned WORDS = 2 ** IN_W;
  localparam int unsigned CODES = 2 ** OUT_W;

  logic             clk;
  logic             rst_n;
  logic             enc_in_valid;
  logic [ IN_W-1:0] enc_in_word;
  logic             enc_out_valid;
  logic [OUT_W-1:0] enc_out_code;
  logic             loop_out_valid;
  logic [ IN_W-1:0] loop_out_word;
  logic             dec_in_valid;
  logic [OUT_W-1:0] dec_in_code;
  logic             dec_out_valid;
  logic [ IN_W-1:0] dec_out_word;

  int               reference_code [WORDS];
  int               reference_rank [CODES];
  int               valid_words;
  int               errors;
  int               encoded;
  int               looped;
  int               decoded;
  int               sent_words     [    $];
  int               sent_codes     [    $];

  crz_mod_encoder u_encoder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_in_valid),
      .in_word  (enc_in_word),
      .out_valid(enc_out_valid),
      .out_code (enc_out_code)
  );

  crz_mod_decoder u_loop_decoder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_out_valid),
      .in_code  (enc_out_code),
      .out_valid(loop_out_valid),
      .out_word (loop_out_word)
  );

  crz_mod_decoder u_decoder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_in_valid),
      .in_code  (dec_in_code),
      .out_valid(dec_out_valid),
      .out_word (dec_out_word)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  function automatic int longest(logic [OUT_W-1:0] code, logic value);
    int run = 0;
    int best = 0;
    for (int i = OUT_W - 1; i >= 0; i--) begin
      run  = (code[i] == value) ? run + 1 : 0;
      best = (run > best) ? run : best;
    end
    return best;
  endfunction

  function automatic int leading(logic [OUT_W-1:0] code, logic value);
    for (int i = 0; i < OUT_W; i++) if (code[OUT_W-1-i] != value) return i;
    return OUT_W;
  endfunction

  function automatic int trailing(logic [OUT_W-1:0] code, logic value);
    for (int i = 0; i < OUT_W; i++) if (code[i] != value) return i;
    return OUT_W;
  endfunction

  // Check the word rules directly on the bits
  function automatic bit word_ok(logic [OUT_W-1:0] code);
    logic even_any = 1'b0;
    logic odd_any = 1'b0;
    for (int i = 0; i < OUT_W; i++) begin
      if (i % 2 == 0) even_any |= code[OUT_W-1-i];
      else odd_any |= code[OUT_W-1-i];
    end
    return longest(
        code, 1'b1
    ) <= 4 && leading(
        code, 1'b1
    ) <= 2 && trailing(
        code, 1'b1
    ) <= 2 && leading(
        code, 1'b0
    ) <= 7 && trailing(
        code, 1'b0
    ) <= 7 && even_any && odd_any;
  endfunction

  // Compare the encoder and the looped decoder
  always @(posedge clk) begin
    if (rst_n && enc_out_valid) begin
      int word;
      word = sent_words.pop_front();
      if (enc_out_code !== OUT_W'(reference_code[word])) begin
        if (errors < 10)
          $display("encode %04x: expected %05x got %05x", word, reference_code[word], enc_out_code);
        errors++;
      end
      if (!word_ok(enc_out_code)) begin
        if (errors < 10)
          $display("encode %04x: code %05x breaks the word rules", word, enc_out_code);
        errors++;
      end
      sent_codes.push_back(word);
      encoded++;
    end
    if (rst_n && loop_out_valid) begin
      int word;
      word = sent_codes.pop_front();
      if (loop_out_word !== IN_W'(word)) begin
        if (errors < 10) $display("decode of encode %04x: got %04x", word, loop_out_word);
        errors++;
      end
      looped++;
    end
  end

  // Compare the decoder on every 17-bit word
  int decoder_queue[$];
  always @(posedge clk) begin
    if (rst_n && dec_out_valid) begin
      int code;
      int expected;
      code = decoder_queue.pop_front();
      expected = (reference_rank[code] >= 0 && reference_rank[code] < WORDS) ? reference_rank[code] : 0;
      if (dec_out_word !== IN_W'(expected)) begin
        if (errors < 10)
          $display("decode %05x: expected %04x got %04x", code, expected, dec_out_word);
        errors++;
      end
      decoded++;
    end
  end

  initial begin
    int seed;
    int gap_percent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    encoded = 0;
    looped = 0;
    decoded = 0;

    // Rank every valid word in increasing order
    valid_words = 0;
    for (int c = 0; c < CODES; c++) begin
      reference_rank[c] = -1;
      if (word_ok(OUT_W'(c))) begin
        if (valid_words < WORDS) reference_code[valid_words] = c;
        reference_rank[c] = valid_words;
        valid_words++;
      end
    end
    $display("reference: %0d valid words, largest codeword %05x", valid_words,
             reference_code[WORDS-1]);

    rst_n        = 1'b0;
    enc_in_valid = 1'b0;
    enc_in_word  = '0;
    dec_in_valid = 1'b0;
    dec_in_code  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Encode every word with random gaps
    gap_percent = 20;
    $display("encoding %0d words", WORDS);
    for (int w = 0; w < WORDS; w++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        enc_in_valid <= 1'b0;
        enc_in_word  <= IN_W'($urandom);
        @(posedge clk);
      end
      enc_in_valid <= 1'b1;
      enc_in_word  <= IN_W'(w);
      sent_words.push_back(w);
      @(posedge clk);
      if (w % 16384 == 16383) $display("  %0d words sent", w + 1);
    end
    enc_in_valid <= 1'b0;

    // Decode every 17-bit word
    $display("decoding %0d words", CODES);
    for (int c = 0; c < CODES; c++) begin
      dec_in_valid <= 1'b1;
      dec_in_code  <= OUT_W'(c);
      decoder_queue.push_back(c);
      @(posedge clk);
    end
    dec_in_valid <= 1'b0;
    repeat (2 * OUT_W + 4) @(posedge clk);

    $display("encoded %0d, looped back %0d, decoded %0d, errors %0d", encoded, looped, decoded,
             errors);
    if (errors == 0 && encoded == WORDS && looped == WORDS && decoded == CODES &&
        valid_words >= WORDS)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
