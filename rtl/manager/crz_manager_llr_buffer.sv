// Channel LLR buffer

module crz_manager_llr_buffer #(
    parameter int unsigned SLOTS = crz_pkg::LLR_SLOTS,
    parameter int unsigned Z = crz_pkg::LDPC_Z
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] write_info_we,
    input logic [1:0][1:0] write_info_slot,
    input logic [1:0][7:0] write_info_col,
    input logic [1:0][Z-1:0][crz_pkg::LLR_W-1:0] write_info_data,
    input logic [1:0] write_parity_we,
    input logic [1:0][1:0] write_parity_slot,
    input logic [1:0][3:0] write_parity_col,
    input logic [1:0][Z-1:0][crz_pkg::LLR_W-1:0] write_parity_data,
    crz_llr_rd_if.rsp rd,
    input logic erase_en,
    input logic [SLOTS-1:0] erase_info_sel,
    input logic [SLOTS-1:0] erase_parity_sel,
    input logic erase_we,
    input logic [1:0] erase_slot,
    input logic [crz_pkg::LDPC_COL_W-1:0] erase_col,
    input logic [Z-1:0][crz_pkg::LLR_W-1:0] erase_wdata,
    output logic [Z-1:0][crz_pkg::LLR_W-1:0] erase_rdata,
    output logic collision
);
  import crz_pkg::*;

  localparam int unsigned WORD_W = Z * LLR_W;
  localparam int unsigned INFO_W = $clog2(LDPC_INFO_COLS);
  localparam int unsigned PARITY_W = $clog2(LDPC_ROWS);

  logic [SLOTS-1:0]               info_en;
  logic [SLOTS-1:0]               info_we;
  logic [SLOTS-1:0][  INFO_W-1:0] info_addr;
  logic [SLOTS-1:0][  WORD_W-1:0] info_wdata;
  logic [SLOTS-1:0][  WORD_W-1:0] info_rdata;
  logic [SLOTS-1:0]               par_en;
  logic [SLOTS-1:0]               par_we;
  logic [SLOTS-1:0][PARITY_W-1:0] par_addr;
  logic [SLOTS-1:0][  WORD_W-1:0] par_wdata;
  logic [SLOTS-1:0][  WORD_W-1:0] par_rdata;
  logic [SLOTS-1:0]               hit;

  logic                           read_parity;
  logic [      1:0]               read_slot;
  logic                           read_valid;
  logic                           erase_parity;
  logic [      1:0]               erase_read_slot;

  // Steer writes and reads to the slot macros
  always_comb begin
    collision = 1'b0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      info_en[s] = 1'b0;
      info_we[s] = 1'b0;
      info_addr[s] = '0;
      info_wdata[s] = '0;
      par_en[s] = 1'b0;
      par_we[s] = 1'b0;
      par_addr[s] = '0;
      par_wdata[s] = '0;
      for (int w = 0; w < 2; w++) begin
        if (write_info_we[w] && write_info_slot[w] == 2'(s)) begin
          collision = collision | info_we[s];
          info_en[s] = 1'b1;
          info_we[s] = 1'b1;
          info_addr[s] = INFO_W'(write_info_col[w]);
          info_wdata[s] = write_info_data[w];
        end
        if (write_parity_we[w] && write_parity_slot[w] == 2'(s)) begin
          collision = collision | par_we[s];
          par_en[s] = 1'b1;
          par_we[s] = 1'b1;
          par_addr[s] = PARITY_W'(write_parity_col[w]);
          par_wdata[s] = write_parity_data[w];
        end
      end
      hit[s] = rd.en && rd.slot == 2'(s);
      if (hit[s] && rd.col < LDPC_COL_W'(LDPC_INFO_COLS)) begin
        collision = collision | info_we[s];
        if (!info_we[s]) begin
          info_en[s]   = 1'b1;
          info_addr[s] = INFO_W'(rd.col);
        end
      end
      if (hit[s] && rd.col >= LDPC_COL_W'(LDPC_INFO_COLS)) begin
        collision = collision | par_we[s];
        if (!par_we[s]) begin
          par_en[s]   = 1'b1;
          par_addr[s] = PARITY_W'(rd.col - LDPC_COL_W'(LDPC_INFO_COLS));
        end
      end

      // Erase engine, which owns the slot between its fill and its job
      if (erase_info_sel[s]) begin
        collision = collision | info_en[s];
        info_en[s] = 1'b1;
        info_we[s] = erase_we;
        info_addr[s] = INFO_W'(erase_col);
        info_wdata[s] = erase_wdata;
      end
      if (erase_parity_sel[s]) begin
        collision = collision | par_en[s];
        par_en[s] = 1'b1;
        par_we[s] = erase_we;
        par_addr[s] = PARITY_W'(erase_col - LDPC_COL_W'(LDPC_INFO_COLS));
        par_wdata[s] = erase_wdata;
      end
    end
  end

  // Return the raw macro word to the erase engine one clock after its read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      erase_parity <= 1'b0;
      erase_read_slot <= '0;
    end else if (erase_en) begin
      erase_parity <= erase_col >= LDPC_COL_W'(LDPC_INFO_COLS);
      erase_read_slot <= erase_slot;
    end
  end

  assign erase_rdata = (erase_read_slot >= 2'(SLOTS)) ? '0 :
      erase_parity ? par_rdata[erase_read_slot] : info_rdata[erase_read_slot];

  for (genvar s = 0; s < int'(SLOTS); s++) begin : g_slot
    crz_ram_sp #(
        .WORDS       (LDPC_INFO_COLS),
        .WIDTH       (WORD_W),
        .ALWAYS_MACRO(1'b1)
    ) u_info (
        .clk  (clk),
        .en   (info_en[s]),
        .we   (info_we[s]),
        .addr (info_addr[s]),
        .wdata(info_wdata[s]),
        .rdata(info_rdata[s])
    );

    crz_ram_sp #(
        .WORDS       (LDPC_ROWS),
        .WIDTH       (WORD_W),
        .ALWAYS_MACRO(1'b1)
    ) u_parity (
        .clk  (clk),
        .en   (par_en[s]),
        .we   (par_we[s]),
        .addr (par_addr[s]),
        .wdata(par_wdata[s]),
        .rdata(par_rdata[s])
    );
  end

  // Register the column for the second clock of latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_slot <= '0;
      read_parity <= 1'b0;
      rd.data <= '0;
    end else begin
      read_valid  <= rd.en;
      read_slot   <= rd.slot;
      read_parity <= rd.col >= LDPC_COL_W'(LDPC_INFO_COLS);
      if (read_valid && read_slot < 2'(SLOTS)) begin
        rd.data <= read_parity ? par_rdata[read_slot] : info_rdata[read_slot];
      end
    end
  end

endmodule
