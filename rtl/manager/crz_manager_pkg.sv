// Sector manager types

package crz_manager_pkg;

  localparam int unsigned STOP_MARGIN = 600;
  localparam int unsigned DESC_ENTRIES = 16;
  localparam int unsigned DESC_W = $clog2(DESC_ENTRIES);
  localparam int unsigned TIME_W = 16;
  localparam int unsigned ORDER_W = 8;
  localparam int unsigned MIN_DECODE_CLOCKS = 900;
  localparam int unsigned ITER_CLOCKS = 540;
  localparam int unsigned MARGIN_W = 18;
  localparam int unsigned LOAD_CLOCKS = crz_pkg::LDPC_COLS;

  typedef enum logic [2:0] {
    SECTOR_WAIT,
    SECTOR_QUEUED,
    SECTOR_RUNNING,
    SECTOR_REPLAY_WAIT,
    SECTOR_REPLAY,
    SECTOR_SECOND_WAIT,
    SECTOR_FINAL
  } sector_state_e;

  // Data field of the reduced code at lifting size z, equal to the sector format at 256
  function automatic int unsigned shorten_bits(input int unsigned z);
    return crz_pkg::LDPC_SHORTEN * z / crz_pkg::LDPC_Z;
  endfunction

  function automatic int unsigned data_bits(input int unsigned z);
    return crz_pkg::LDPC_COLS * z - shorten_bits(z);
  endfunction

  function automatic int unsigned frame_bits(input int unsigned z);
    return crz_pkg::FRAME_LEAD + data_bits(z) + crz_pkg::POSTAMBLE_BITS;
  endfunction

  function automatic int unsigned data_blocks(input int unsigned z);
    return crz_pkg::BLOCKS * z / crz_pkg::LDPC_Z;
  endfunction

  // Clocks of one replay pass
  function automatic int unsigned replay_clocks(input int unsigned lanes);
    return (crz_pkg::FRAME_BITS + lanes - 1) / lanes + 400;
  endfunction

  // Margin a first pass needs to leave room for a replay and a second pass
  function automatic logic [MARGIN_W-1:0] first_need(
      input crz_pkg::crz_retry_e retry, input logic [crz_pkg::ITER_W-1:0] cap_first,
      input logic [crz_pkg::ITER_W-1:0] cap_first_ext, input int unsigned lanes);
    logic [crz_pkg::ITER_W-1:0] cap;
    cap = (retry == crz_pkg::RETRY_EXTENDED) ? cap_first_ext : cap_first;

    // Time a cap of 0 as 1, because the decoder runs one iteration for it
    if (cap == '0) cap = crz_pkg::ITER_W'(1);
    return MARGIN_W'(LOAD_CLOCKS + replay_clocks(
        lanes
    ) + MIN_DECODE_CLOCKS) + MARGIN_W'(ITER_CLOCKS) * MARGIN_W'(cap);
  endfunction

endpackage
