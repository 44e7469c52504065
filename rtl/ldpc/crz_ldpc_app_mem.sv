// APP memory banks with write buffer

module crz_ldpc_app_mem
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear_pending,
    input  logic                             rd_en,
    input  logic                             rd_mark,
    input  logic [LDPC_COL_W-1:0]            rd_col,
    output logic [    LDPC_Z-1:0][APP_W-1:0] rd_data,
    input  logic                             wr_en,
    input  logic [LDPC_COL_W-1:0]            wr_col,
    input  logic [    LDPC_Z-1:0][APP_W-1:0] wr_data,
    input  logic                             load_en,
    input  logic [LDPC_COL_W-1:0]            load_col,
    input  logic [    LDPC_Z-1:0][APP_W-1:0] load_data,
    output logic [ LDPC_COLS-1:0]            pending,
    output logic [LDPC_BANKS-1:0]            bank_queued,
    output logic                             queues_empty
);

  localparam int unsigned WORD_W = LDPC_Z * APP_W;

  logic [LDPC_BANKS-1:0]                 queue_valid;
  logic [LDPC_BANKS-1:0][LDPC_COL_W-1:0] queue_col;
  logic [LDPC_BANKS-1:0][    WORD_W-1:0] queue_data;
  logic [LDPC_BANKS-1:0][    WORD_W-1:0] bank_rdata;
  logic [LDPC_BANKS-1:0]                 bank_write;
  logic [LDPC_BANKS-1:0][LDPC_COL_W-1:0] bank_write_col;
  logic [    BANK_W-1:0]                 read_bank;

  function automatic logic [BANK_W-1:0] bank_of(input logic [LDPC_COL_W-1:0] col);
    return BANK_W'(col % LDPC_BANKS);
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] addr_of(input logic [LDPC_COL_W-1:0] col);
    return BANK_ADDR_W'(col >> BANK_W);
  endfunction

  for (genvar b = 0; b < LDPC_BANKS; b++) begin : g_bank
    logic                   read_here;
    logic                   incoming_here;
    logic                   load_here;
    logic                   ram_en;
    logic                   ram_we;
    logic [BANK_ADDR_W-1:0] ram_addr;
    logic [     WORD_W-1:0] ram_wdata;

    assign read_here = rd_en && (bank_of(rd_col) == BANK_W'(b));
    assign incoming_here = wr_en && (bank_of(wr_col) == BANK_W'(b));
    assign load_here = load_en && (bank_of(load_col) == BANK_W'(b));

    // Pick the port user: read, buffered write, new write, load
    always_comb begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = addr_of(queue_col[b]);
      ram_wdata = queue_data[b];
      bank_write_col[b] = queue_col[b];
      if (read_here) begin
        ram_we   = 1'b0;
        ram_addr = addr_of(rd_col);
      end else if (queue_valid[b]) begin
        ram_addr = addr_of(queue_col[b]);
      end else if (incoming_here) begin
        ram_addr = addr_of(wr_col);
        ram_wdata = wr_data;
        bank_write_col[b] = wr_col;
      end else if (load_here) begin
        ram_addr = addr_of(load_col);
        ram_wdata = load_data;
        bank_write_col[b] = load_col;
      end else begin
        ram_en = 1'b0;
        ram_we = 1'b0;
      end
    end

    assign bank_write[b] = ram_en && ram_we;

    // Hold a write that lost the port to a read or an older write
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_valid[b] <= 1'b0;
      end else if (incoming_here && (read_here || queue_valid[b])) begin
        queue_valid[b] <= 1'b1;
      end else if (!read_here) begin
        queue_valid[b] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (incoming_here && (read_here || queue_valid[b])) begin
        queue_col[b]  <= wr_col;
        queue_data[b] <= wr_data;
      end
    end

    crz_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(bank_rdata[b])
    );
  end

  // Select the bank read last
  always_ff @(posedge clk) begin
    if (rd_en) read_bank <= bank_of(rd_col);
  end

  assign rd_data = bank_rdata[read_bank];

  // Track columns whose newest value is not yet in the RAM
  always_ff @(posedge clk) begin
    if (!rst_n || clear_pending) begin
      pending <= '0;
    end else begin
      for (int b = 0; b < LDPC_BANKS; b++) begin
        if (bank_write[b]) pending[bank_write_col[b]] <= 1'b0;
      end
      if (rd_en && rd_mark) pending[rd_col] <= 1'b1;
    end
  end

  assign bank_queued  = queue_valid;
  assign queues_empty = !(|queue_valid);

endmodule
