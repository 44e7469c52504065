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
