// CRC-32 over AXI words

module crz_crc32
  import crz_pkg::AXI_W;
  import crz_pkg::CRC_W;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             valid,
    input  logic [AXI_W-1:0] data,
    output logic [CRC_W-1:0] crc
);

  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  logic [CRC_W-1:0] remainder_q;
  logic [CRC_W-1:0] start;
  logic [CRC_W-1:0] next;

  // Shift in one word, byte 0 first and each byte LSB first
  function automatic logic [CRC_W-1:0] crc_word(logic [CRC_W-1:0] value, logic [AXI_W-1:0] word);
    for (int i = 0; i < AXI_W; i++) begin
      value = (value >> 1) ^ ((value[0] ^ word[i]) ? POLY_REFLECTED : '0);
    end
    return value;
  endfunction

  assign start = clear ? CRC_INIT : remainder_q;
  assign next  = valid ? crc_word(start, data) : start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remainder_q <= CRC_INIT;
    end else begin
      remainder_q <= next;
    end
  end

  assign crc = ~remainder_q;

endmodule
