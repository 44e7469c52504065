// One-read one-write RAM wrapper

module crz_ram_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit ALWAYS_MACRO = 1'b0
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(WORDS)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(WORDS)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned SHAPES = 3;

  // Register-file shapes in order of preference on a tie
  function automatic int unsigned shape_words(input int unsigned index);
    case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned index);
    case (index)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Footprint with the 2 um placement halo, in units of 1e-4 um2
  function automatic longint unsigned shape_footprint(input int unsigned index);
    case (index)
      0: return 64'(1236 * 3760);
      1: return 64'(1236 * 3200);
      default: return 64'(1008 * 2080);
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
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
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
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROWS-1:0] row_read;
    logic [ROWS-1:0] row_write;

    // Split the addresses into macro row and word
    if (ROWS > 1) begin : g_rows
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign read_row = '0;
      assign write_row = '0;
    end

    // Pad the write word with zeros
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_read[r]  = re && (read_row == ROW_W'(r));
      assign row_write[r] = we && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        if (SHAPE == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[r]),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rdata),
              .wen_in   (row_write[r]),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1)
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[r]),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rdata),
              .wen_in   (row_write[r]),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[r]),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rdata),
              .wen_in   (row_write[r]),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1)
          );
        end
      end
    end

    // Select the row read last
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] last_read_row;

      // Remember the row of the last read
      always_ff @(posedge clk) begin
        if (re) last_read_row <= read_row;
      end

      assign rdata = row_rdata[last_read_row][WIDTH-1:0];
    end else begin : g_no_mux
      assign rdata = row_rdata[0][WIDTH-1:0];
    end
  end

endmodule
