// APP memory buffers and banks

module crz_ldpc_app_mem
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear_pending,
    input  logic                                  iter_buffer,
    input  logic                                  rd_en,
    input  logic [LDPC_COL_W-1:0]                 rd_col,
    output logic [    LDPC_Z-1:0][     APP_W-1:0] rd_data,
    input  logic                                  wr_en,
    input  logic [LDPC_COL_W-1:0]                 wr_col,
    input  logic [    LDPC_Z-1:0][     APP_W-1:0] wr_data,
    input  logic                                  load_en,
    input  logic                                  load_buffer,
    input  logic [LDPC_COL_W-1:0]                 load_col,
    input  logic [    LDPC_Z-1:0][     APP_W-1:0] load_data,
    input  logic                                  out_en,
    input  logic                                  out_buffer,
    input  logic [LDPC_COL_W-1:0]                 out_col,
    output logic [    LDPC_Z-1:0][     APP_W-1:0] out_data,
    output logic [ LDPC_COLS-1:0]                 pending,
    output logic [LDPC_BANKS-1:0]                 bank_queued,
    output logic [LDPC_BANKS-1:0]                 write_due,
    output logic [LDPC_BANKS-1:0][LDPC_COL_W-1:0] write_due_col,
    output logic                                  queues_empty
);

  localparam int unsigned WORD_W = LDPC_Z * APP_W;

  logic [ LDPC_BANKS-1:0]                             queue_valid;
  logic [ LDPC_BANKS-1:0][LDPC_COL_W-1:0]             queue_col;
  logic [ LDPC_BANKS-1:0][    WORD_W-1:0]             queue_data;
  logic [ LDPC_BANKS-1:0]                             read_bank_hit;
  logic [ LDPC_BANKS-1:0]                             write_bank_hit;
  logic [ LDPC_BANKS-1:0]                             engine_write;
  logic [ LDPC_BANKS-1:0][LDPC_COL_W-1:0]             engine_write_col;
  logic [APP_BUFFERS-1:0][LDPC_BANKS-1:0][WORD_W-1:0] bank_rdata;
  logic [     BANK_W-1:0]                             read_bank;
  logic                                               read_buffer;
  logic [     BANK_W-1:0]                             out_bank;
  logic                                               out_buffer_q;

  function automatic logic [BANK_W-1:0] bank_of(input logic [LDPC_COL_W-1:0] col);
    return BANK_W'(col % LDPC_BANKS);
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] addr_of(input logic [LDPC_COL_W-1:0] col);
    return BANK_ADDR_W'(col >> BANK_W);
  endfunction

  // Route the layer pipeline's accesses to the banks of its buffer
  for (genvar b = 0; b < LDPC_BANKS; b++) begin : g_engine
    assign read_bank_hit[b] = rd_en && (bank_of(rd_col) == BANK_W'(b));
    assign write_bank_hit[b] = wr_en && (bank_of(wr_col) == BANK_W'(b));

    // Write the buffered word first, then a new one, whenever no read holds the port
    assign engine_write[b] = !read_bank_hit[b] && (queue_valid[b] || write_bank_hit[b]);
    assign engine_write_col[b] = queue_valid[b] ? queue_col[b] : wr_col;

    // Hold a write that lost the port to a read or an older write
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_valid[b] <= 1'b0;
      end else if (write_bank_hit[b] && (read_bank_hit[b] || queue_valid[b])) begin
        queue_valid[b] <= 1'b1;
      end else if (!read_bank_hit[b]) begin
        queue_valid[b] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (write_bank_hit[b] && (read_bank_hit[b] || queue_valid[b])) begin
        queue_col[b]  <= wr_col;
        queue_data[b] <= wr_data;
      end
    end
  end

  for (genvar u = 0; u < APP_BUFFERS; u++) begin : g_buffer
    for (genvar b = 0; b < LDPC_BANKS; b++) begin : g_bank
      logic                   engine_here;
      logic                   load_here;
      logic                   out_here;
      logic                   ram_en;
      logic                   ram_we;
      logic [BANK_ADDR_W-1:0] ram_addr;
      logic [     WORD_W-1:0] ram_wdata;

      assign engine_here = iter_buffer == 1'(u);
      assign load_here = load_en && load_buffer == 1'(u) && bank_of(load_col) == BANK_W'(b);
      assign out_here = out_en && out_buffer == 1'(u) && bank_of(out_col) == BANK_W'(b);

      // Pick the port user: layer read, layer write, load, write-out read
      always_comb begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = addr_of(engine_write_col[b]);
        ram_wdata = queue_valid[b] ? queue_data[b] : wr_data;
        if (engine_here && read_bank_hit[b]) begin
          ram_we   = 1'b0;
          ram_addr = addr_of(rd_col);
        end else if (engine_here && engine_write[b]) begin
          ram_addr = addr_of(engine_write_col[b]);
        end else if (load_here) begin
          ram_addr  = addr_of(load_col);
          ram_wdata = load_data;
        end else if (out_here) begin
          ram_we   = 1'b0;
          ram_addr = addr_of(out_col);
        end else begin
          ram_en = 1'b0;
          ram_we = 1'b0;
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
          .rdata(bank_rdata[u][b])
      );
    end
  end

  // Select the banks read last
  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_bank   <= bank_of(rd_col);
      read_buffer <= iter_buffer;
    end
    if (out_en) begin
      out_bank     <= bank_of(out_col);
      out_buffer_q <= out_buffer;
    end
  end

  assign rd_data  = bank_rdata[read_buffer][read_bank];
  assign out_data = bank_rdata[out_buffer_q][out_bank];

  // Track columns whose newest value is not yet in the RAM
  always_ff @(posedge clk) begin
    if (!rst_n || clear_pending) begin
      pending <= '0;
    end else begin
      for (int b = 0; b < LDPC_BANKS; b++) begin
        if (engine_write[b]) pending[engine_write_col[b]] <= 1'b0;
      end
      if (rd_en) pending[rd_col] <= 1'b1;
    end
  end

  assign bank_queued = queue_valid;

  // Show the writes that take their bank unless a read is issued to it
  for (genvar b = 0; b < LDPC_BANKS; b++) begin : g_write_due
    assign write_due[b] = queue_valid[b] || write_bank_hit[b];
  end

  assign write_due_col = engine_write_col;
  assign queues_empty  = !(|queue_valid);

endmodule
