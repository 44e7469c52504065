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

  typedef enum logic [2:0] {
    SECTOR_WAIT,
    SECTOR_QUEUED,
    SECTOR_RUNNING,
    SECTOR_REPLAY_WAIT,
    SECTOR_REPLAY,
    SECTOR_SECOND_WAIT,
    SECTOR_FINAL
  } sector_state_e;

endpackage
