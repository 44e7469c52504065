// Sample buffer

module crz_manager_samples #(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    crz_frame_if.mon frame,
    input logic [1:0] frame_slot,
    input logic read_en,
    input logic [1:0] read_slot,
    input logic [$clog2((crz_pkg::FRAME_BITS+LANES-1)/LANES)-1:0] read_addr,
    output logic [LANES-1:0][crz_pkg::EQ_W:0] read_data,
    output logic collision
);
  import crz_pkg::*;

  localparam int unsigned WORDS = (FRAME_BITS + LANES - 1) / LANES;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned WORD_W = LANES * (EQ_W + 1);

  logic [      ADDR_W-1:0]             write_addr;
  logic [      WORD_W-1:0]             write_word;
  logic [SAMPLE_SLOTS-1:0]             ram_en;
  logic [SAMPLE_SLOTS-1:0]             ram_we;
  logic [SAMPLE_SLOTS-1:0][ADDR_W-1:0] ram_addr;
  logic [SAMPLE_SLOTS-1:0][WORD_W-1:0] ram_rdata;
  logic [             1:0]             read_slot_q;

  // Pack erase above each sample
  always_comb begin
    for (int i = 0; i < LANES; i++) write_word[i*(EQ_W+1)+:EQ_W+1] = {frame.erase[i], frame.y[i]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_addr  <= '0;
      read_slot_q <= '0;
    end else begin
      if (frame.valid) begin
        write_addr <= frame.last ? '0 : (frame.first ? ADDR_W'(1) : write_addr + ADDR_W'(1));
      end
      if (read_en) read_slot_q <= read_slot;
    end
  end

  // Keep the live write and the replay read in separate slots
  always_comb begin
    collision = 1'b0;
    for (int s = 0; s < int'(SAMPLE_SLOTS); s++) begin
      ram_we[s]   = frame.valid && frame_slot == 2'(s);
      ram_en[s]   = ram_we[s] || (read_en && read_slot == 2'(s));
      ram_addr[s] = ram_we[s] ? (frame.first ? '0 : write_addr) : read_addr;
      collision   = collision | (ram_we[s] && read_en && read_slot == 2'(s));
    end
  end

  for (genvar s = 0; s < int'(SAMPLE_SLOTS); s++) begin : g_slot
    crz_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[s]),
        .we   (ram_we[s]),
        .addr (ram_addr[s]),
        .wdata(write_word),
        .rdata(ram_rdata[s])
    );
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) read_data[i] = ram_rdata[read_slot_q][i*(EQ_W+1)+:EQ_W+1];
  end

endmodule
