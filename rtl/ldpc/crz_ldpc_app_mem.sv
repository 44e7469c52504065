// APP memory buffers and banks

module crz_ldpc_app_mem
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned WIDTH = LDPC_Z * APP_W
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear_pending,
    input  logic                                  iter_buffer,
    input  logic                                  rd_en,
    input  logic [LDPC_COL_W-1:0]                 rd_col,
    input  logic [LDPC_COL_W-1:0]                 rd_col_next,
    output logic [     WIDTH-1:0]                 rd_data,
    input  logic                                  wr_en,
    input  logic [LDPC_COL_W-1:0]                 wr_col,
    input  logic [LDPC_COL_W-1:0]                 wr_col_next,
    input  logic [     WIDTH-1:0]                 wr_data,
    input  logic                                  load_en,
    input  logic                                  load_buffer,
    input  logic [LDPC_COL_W-1:0]                 load_col,
    input  logic [     WIDTH-1:0]                 load_data,
    input  logic                                  out_en,
    input  logic                                  out_buffer,
    input  logic [LDPC_COL_W-1:0]                 out_col,
    output logic [     WIDTH-1:0]                 out_data,
    output logic [ LDPC_COLS-1:0]                 pending,
    output logic [LDPC_BANKS-1:0]                 bank_queued,
    output logic [LDPC_BANKS-1:0]                 write_due,
    output logic [LDPC_BANKS-1:0][LDPC_COL_W-1:0] write_due_col,
    output logic                                  queues_empty
);

  // A narrower word keeps fewer macro slices, for a layout of one slice
  localparam int unsigned WORD_W = WIDTH;
  localparam int unsigned SLICE_W = APP_SLICE_W;
  localparam int unsigned SLICES = slice_count(WIDTH, SLICE_W);
  localparam int unsigned LAST_SLICE_W = WORD_W - (SLICES - 1) * SLICE_W;

  logic [ LDPC_BANKS-1:0]                                  queue_valid;
  logic [ LDPC_BANKS-1:0][LDPC_COL_W-1:0]                  queue_col;
  logic [ LDPC_BANKS-1:0]                                  queue_take;
  logic [ LDPC_BANKS-1:0]                                  queue_valid_next;
  logic [ LDPC_BANKS-1:0][LDPC_COL_W-1:0]                  queue_col_next;
  logic [ LDPC_BANKS-1:0][LDPC_COL_W-1:0]                  write_col_next;
  logic [ LDPC_BANKS-1:0][    SLICES-1:0]                  queued_copy;
  logic [ LDPC_BANKS-1:0][    SLICES-1:0][BANK_ADDR_W-1:0] read_addr_copy;
  logic [ LDPC_BANKS-1:0][    SLICES-1:0][BANK_ADDR_W-1:0] write_addr_copy;
  logic [ LDPC_BANKS-1:0][    WORD_W-1:0]                  queue_data;
  logic [ LDPC_BANKS-1:0]                                  read_bank_hit;
  logic [ LDPC_BANKS-1:0]                                  write_bank_hit;
  logic [ LDPC_BANKS-1:0]                                  engine_write;
  logic [ LDPC_BANKS-1:0][LDPC_COL_W-1:0]                  engine_write_col;
  logic [APP_BUFFERS-1:0][LDPC_BANKS-1:0][     WORD_W-1:0] bank_rdata;
  logic [     BANK_W-1:0]                                  read_bank;
  logic                                                    read_buffer;
  logic [     BANK_W-1:0]                                  out_bank;
  logic                                                    out_buffer_q;

  logic [     WORD_W-1:0]                                  write_word;
  logic [     WORD_W-1:0]                                  load_word;

  assign write_word = wr_data;
  assign load_word  = load_data;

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
    assign queue_take[b] = write_bank_hit[b] && (read_bank_hit[b] || queue_valid[b]);

    always_comb begin
      queue_valid_next[b] = queue_valid[b];
      if (!rst_n) queue_valid_next[b] = 1'b0;
      else if (queue_take[b]) queue_valid_next[b] = 1'b1;
      else if (!read_bank_hit[b]) queue_valid_next[b] = 1'b0;
    end

    assign queue_col_next[b] = queue_take[b] ? wr_col : queue_col[b];
    assign write_col_next[b] = queue_valid_next[b] ? queue_col_next[b] : wr_col_next;

    always_ff @(posedge clk) begin
      queue_valid[b] <= queue_valid_next[b];
      queue_col[b]   <= queue_col_next[b];
      if (queue_take[b]) queue_data[b] <= wr_data;
    end

    // Copy the bank controls once for each slice of macros
    // The copies are taken a clock ahead from the next-state values, so each slice gets its own
    // registered address and queue flag and no net drives the whole bank. The keep attribute stops
    // synthesis from merging the copies.
    for (genvar s = 0; s < SLICES; s++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk) begin
        queued_copy[b][s]     <= queue_valid_next[b];
        read_addr_copy[b][s]  <= addr_of(rd_col_next);
        write_addr_copy[b][s] <= addr_of(write_col_next[b]);
      end
    end
  end

  for (genvar u = 0; u < APP_BUFFERS; u++) begin : g_buffer
    for (genvar b = 0; b < LDPC_BANKS; b++) begin : g_bank
      logic engine_here;
      logic load_here;
      logic out_here;

      assign engine_here = iter_buffer == 1'(u);
      assign load_here = load_en && load_buffer == 1'(u) && bank_of(load_col) == BANK_W'(b);
      assign out_here = out_en && out_buffer == 1'(u) && bank_of(out_col) == BANK_W'(b);

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        localparam int unsigned LOW = s * SLICE_W;
        localparam int unsigned BITS = (s == SLICES - 1) ? LAST_SLICE_W : SLICE_W;

        logic                   engine_write_here;
        logic                   ram_en;
        logic                   ram_we;
        logic [BANK_ADDR_W-1:0] ram_addr;
        logic [       BITS-1:0] ram_wdata;

        assign engine_write_here = !read_bank_hit[b] && (queued_copy[b][s] || write_bank_hit[b]);

        // Pick the port user: layer read, layer write, load, write-out read
        always_comb begin
          ram_en = 1'b1;
          ram_we = 1'b1;
          ram_addr = write_addr_copy[b][s];
          ram_wdata = queued_copy[b][s] ? queue_data[b][LOW+:BITS] : write_word[LOW+:BITS];
          if (engine_here && read_bank_hit[b]) begin
            ram_we   = 1'b0;
            ram_addr = read_addr_copy[b][s];
          end else if (engine_here && engine_write_here) begin
            ram_addr = write_addr_copy[b][s];
          end else if (load_here) begin
            ram_addr  = addr_of(load_col);
            ram_wdata = load_word[LOW+:BITS];
          end else if (out_here) begin
            ram_we   = 1'b0;
            ram_addr = addr_of(out_col);
          end else begin
            ram_en = 1'b0;
            ram_we = 1'b0;
          end
        end

        crz_ram_sp #(
            .WORDS       (BANK_WORDS),
            .WIDTH       (BITS),
            .ALWAYS_MACRO(1'b1)
        ) u_bank (
            .clk  (clk),
            .en   (ram_en),
            .we   (ram_we),
            .addr (ram_addr),
            .wdata(ram_wdata),
            .rdata(bank_rdata[u][b][LOW+:BITS])
        );
      end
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
