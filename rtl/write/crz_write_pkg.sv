// Write path constants

package crz_write_pkg;

  import crz_pkg::LDPC_Z;
  import crz_pkg::LDPC_ROWS;

  localparam int unsigned CODE_WORDS = crz_pkg::MOD_WORDS / 2;
  localparam int unsigned CODE_ADDR_W = $clog2(CODE_WORDS);
  localparam int unsigned PARITY_WORDS = LDPC_ROWS;
  localparam int unsigned PARITY_ADDR_W = $clog2(PARITY_WORDS);

  localparam int unsigned COL_WEIGHT = 3;
  localparam int unsigned ROW_W = $clog2(LDPC_ROWS);
  localparam int unsigned SHIFT_W = $clog2(LDPC_Z);

  typedef logic [COL_WEIGHT-1:0][ROW_W-1:0] col_rows_t;
  typedef logic [COL_WEIGHT-1:0][SHIFT_W-1:0] col_shifts_t;

  // Rotate a block so that bit i takes bit (i + s) mod Z
  function automatic logic [LDPC_Z-1:0] rotate(logic [LDPC_Z-1:0] block, logic [SHIFT_W-1:0] s);
    return (block >> s) | (block << (LDPC_Z - int'(s)));
  endfunction

  // Row of the row RAM that holds parity block k once the sector is encoded
  function automatic logic [ROW_W-1:0] parity_row(logic [PARITY_ADDR_W-1:0] k);
    return k == '0 ? ROW_W'(LDPC_ROWS - 1) : ROW_W'(k - 1'b1);
  endfunction

endpackage
