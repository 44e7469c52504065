// Soft detector definitions

package crz_sd_pkg;

  import crz_pkg::*;

  // Engine arithmetic
  localparam int unsigned PM_W = 16;
  localparam int unsigned BM_W = 13;
  localparam int unsigned STEP_BM_W = 14;
  localparam int unsigned ERR_W = 10;
  localparam int unsigned PROD_W = 18;
  localparam int unsigned PRED_W = 12;
  localparam int unsigned MAG_W = 8;
  localparam int unsigned SQ_W = 16;
  localparam int unsigned WSQ_W = SQ_W + NP_WEIGHT_W;
  localparam int unsigned CH_W = 11;
  localparam int unsigned REL_W = 6;
  localparam int unsigned SHIFT_MAX = 7;
  localparam int unsigned WEIGHT_SHIFT = 10;
  localparam int unsigned CH_CLAMP = 1023;
  localparam int unsigned MAG_CLAMP = 255;
  localparam int unsigned REL_MAX = 63;

  // Metric bounds behind the modulo comparison
  localparam int unsigned BM_MAX = 5246;
  localparam int unsigned SPREAD_MAX = 4 * BM_MAX;
  localparam int unsigned KNOWN_COST = 4095;

  // Trellis
  localparam int unsigned STATE_W = 4;
  localparam int unsigned BRANCHES = 32;
  localparam int unsigned PATHS = 64;
  localparam int unsigned SLICE_BRANCHES = BRANCHES / NP_PATTERNS;
  localparam int unsigned RE_DEPTH = 21;

  // Window geometry
  localparam int unsigned WINDOWS = 303;
  localparam int unsigned WIN_W = 9;
  localparam int unsigned LAST_WINDOW = WINDOWS - 1;
  localparam int unsigned LAST_SPAN = WIN_WARMUP + 34 + WIN_TAIL;
  localparam int unsigned STEPS_FULL = WIN_SPAN / 2;
  localparam int unsigned STEPS_LAST = LAST_SPAN / 2;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned PAIRS = WIN_PAYLOAD / 2;
  localparam int unsigned PAIRS_LAST = 17;
  localparam int unsigned FIRST_OUT_STEP = 24;
  localparam int unsigned PAIR_W = 6;
  localparam int unsigned OVERLAP = WIN_WARMUP + WIN_TAIL;
  localparam int unsigned POSTAMBLE_START = WIN_WARMUP + 34;

  // Code bits of the last 24 bits of sync mark B, bit 23 recorded first
  localparam logic [WIN_WARMUP-1:0] MARK_B_TAIL_CODE = SYNC_MARK_B[WIN_WARMUP-1:0];

  // Engine count and buffer states
  localparam int unsigned ENGINES = SD_ENGINES;
  localparam int unsigned ENGINE_W = 3;

  typedef enum logic [1:0] {
    STORE_EMPTY = 2'd0,
    STORE_FILL  = 2'd1,
    STORE_FULL  = 2'd2,
    STORE_BUSY  = 2'd3
  } crz_sd_store_e;

  typedef enum logic [1:0] {
    HALF_FREE  = 2'd0,
    HALF_WRITE = 2'd1,
    HALF_READY = 2'd2
  } crz_sd_half_e;

  // Window description written with the first row of a window
  typedef struct packed {
    logic          first_win;
    logic          last_win;
    logic [1:0]    llr_slot;
    crz_target_t   target;
    crz_sd_param_t sd;
  } crz_sd_win_t;

  // Step tag travelling down the engine pipeline
  typedef struct packed {
    logic                  valid;
    logic                  start;
    logic                  finish;
    logic                  first_win;
    logic                  last_win;
    logic                  half;
    logic [STEP_W-1:0]     step;
    logic [2:0]            shift;
    logic [1:0]            out_erase;
    logic [1:0][LLR_W-1:0] out_apriori;
  } crz_sd_tag_t;

endpackage
