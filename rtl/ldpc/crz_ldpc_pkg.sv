// LDPC decoder widths

package crz_ldpc_pkg;

  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;

  // Message widths
  localparam int unsigned APP_W = 8;
  localparam int signed APP_MAX = 127;
  localparam int unsigned MAG_W = 6;
  localparam int unsigned MAG_MAX = 63;
  localparam int unsigned CHK_W = 5;
  localparam int unsigned CHK_MAX = 31;
  localparam int unsigned IDX_W = $clog2(LDPC_MAX_DEGREE);

  // Compressed check state of one row: normalized min1, min2, index of min1, sign product
  typedef struct packed {
    logic [CHK_W-1:0] min1;
    logic [CHK_W-1:0] min2;
    logic [IDX_W-1:0] idx;
    logic             sign;
  } crz_ldpc_chk_t;

  localparam int unsigned CHK_STATE_W = $bits(crz_ldpc_chk_t);

  // Schedule and memory sizes
  localparam int unsigned APP_BUFFERS = 2;
  localparam int unsigned EDGE_W = $clog2(LDPC_EDGES);
  localparam int unsigned LAYER_W = $clog2(LDPC_LAYERS);
  localparam int unsigned BANK_W = $clog2(LDPC_BANKS);
  localparam int unsigned BANK_WORDS = (LDPC_COLS + LDPC_BANKS - 1) / LDPC_BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned QFIFO_WORDS = 64;
  localparam int unsigned QFIFO_ADDR_W = $clog2(QFIFO_WORDS);

  // Macro slices with their own registered controls, eight macros each, the last one wider
  localparam int unsigned STATE_SLICE_W = 8 * 46;
  localparam int unsigned APP_SLICE_W = 8 * 28;
  localparam int unsigned APP_SLICES = (LDPC_Z * APP_W) / APP_SLICE_W;

  // Known zeros at the start of block column 0 of a code lifted by z, the product's share of the
  // column rounded down
  function automatic int unsigned shorten_bits(input int unsigned z);
    return LDPC_SHORTEN * z / LDPC_Z;
  endfunction

  // Macro slices of a word, at least one
  function automatic int unsigned slice_count(input int unsigned width, input int unsigned slice);
    return (width < slice) ? 1 : width / slice;
  endfunction

  // Schedule length of one iteration in layers
  localparam int unsigned LAYER_COUNT_W = ITER_W + LAYER_W;

endpackage
