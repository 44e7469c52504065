// Single-port RAM wrapper

module crz_ram_sp #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit ALWAYS_MACRO = 1'b0
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned SHAPES = 9;

  // Macro shapes in order of preference on a tie
  function automatic int unsigned shape_words(input int unsigned index);
    case (index)
      0: return 256;
      1: return 64;
      2: return 2048;
      3: return 128;
      4: return 256;
      5: return 256;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned index);
    case (index)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 64;
      4: return 32;
      5: return 34;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  // Footprint with the 2 um placement halo, in units of 1e-4 um2
  function automatic longint unsigned shape_footprint(input int unsigned index);
    case (index)
      0: return 64'(3725 * 8800);
      1: return 64'(3725 * 5080);
      2: return 64'(2433 * 17060);
      3: return 64'(2072 * 2560);
      4: return 64'(1236 * 4600);
      5: return 64'(1293 * 4600);
      6: return 64'(951 * 1520);
      7: return 64'(1711 * 1000);
      default: return 64'(1863 * 1000);
    endcase
  endfunction

  // Pick the shape of least total footprint
  function automatic int unsigned pick_shape(input int unsigned words, input int unsigned width);
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned best;
    int unsigned rows;
    int unsigned cols;
    best = 0;
    best_cost = '1;
    for (int unsigned index = 0; index < SHAPES; index++) begin
      rows = (words + shape_words(index) - 1) / shape_words(index);
      cols = (width + shape_width(index) - 1) / shape_width(index);
      cost = 64'(rows) * 64'(cols) * shape_footprint(index);
      if (cost < best_cost) begin
        best_cost = cost;
        best = index;
      end
    end
    return best;
  endfunction

  // A memory that is a macro in the product keeps one when it is built narrower (ALWAYS_MACRO)
  if (WORDS * WIDTH <= FLOP_BITS_MAX && !ALWAYS_MACRO) begin : g_flop
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
      if (en && !we) rdata <= mem[addr];
    end
  end else begin : g_macro
    localparam int unsigned SHAPE = pick_shape(WORDS, WIDTH);
    localparam int unsigned MACRO_WORDS = shape_words(SHAPE);
    localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROWS-1:0] row_enable;

    // Split the address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
    end

    // Pad the write word with zeros
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_enable[r] = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        if (SHAPE == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (SHAPE == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (SHAPE == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (SHAPE == 3) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (SHAPE == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (SHAPE == 5) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (SHAPE == 6) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (SHAPE == 7) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end
      end
    end

    // Select the row read last
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] read_row;

      // Remember the row of the last read
      always_ff @(posedge clk) begin
        if (en && !we) read_row <= row;
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_no_mux
      assign rdata = row_rdata[0][WIDTH-1:0];
    end
  end

endmodule
