// Sample buffer

module crz_manager_samples #(
    parameter int unsigned LANES = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
          crz_frame_if.mon       frame,
    input logic            [1:0] frame_slot
);
  import crz_pkg::*;

  localparam int unsigned WORDS = (FRAME_BITS + LANES - 1) / LANES;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned WORD_W = LANES * (EQ_W + 1);

  logic [      ADDR_W-1:0]             write_addr;
  logic [      WORD_W-1:0]             write_word;
  logic [SAMPLE_SLOTS-1:0]             ram_we;
  logic [SAMPLE_SLOTS-1:0][ADDR_W-1:0] ram_addr;
  // The replay read of the stored samples is not built, so the read data has no reader yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SAMPLE_SLOTS-1:0][WORD_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pack erase above each sample
  always_comb begin
    for (int i = 0; i < LANES; i++) write_word[i*(EQ_W+1)+:EQ_W+1] = {frame.erase[i], frame.y[i]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_addr <= '0;
    end else if (frame.valid) begin
      write_addr <= frame.last ? '0 : (frame.first ? ADDR_W'(1) : write_addr + ADDR_W'(1));
    end
  end

  // Write each frame clock into its slot
  always_comb begin
    for (int s = 0; s < int'(SAMPLE_SLOTS); s++) begin
      ram_we[s]   = frame.valid && frame_slot == 2'(s);
      ram_addr[s] = frame.first ? '0 : write_addr;
    end
  end

  for (genvar s = 0; s < int'(SAMPLE_SLOTS); s++) begin : g_slot
    crz_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_we[s]),
        .we   (ram_we[s]),
        .addr (ram_addr[s]),
        .wdata(write_word),
        .rdata(ram_rdata[s])
    );
  end

endmodule
