// Cierzo-RDC shared definitions

package crz_pkg;

  // Clocking and lanes
  localparam int unsigned LANES_LARGE = 8;
  localparam int unsigned LANES_SMALL = 4;
  localparam int unsigned MAX_LANES = 8;

  // AFE port
  localparam int unsigned ADC_W = 6;
  localparam int unsigned GAIN_CODE_W = 8;
  localparam int unsigned PHASE_CODE_W = 7;
  localparam int unsigned PRECOMP_W = 3;
  localparam int unsigned AFE_CODE_LATENCY = 2;
  localparam logic [GAIN_CODE_W-1:0] GAIN_CODE_NOMINAL = 8'd128;
  // Largest phase-code change in one clock is this many codes per lane
  localparam int unsigned PHASE_STEP_PER_LANE = 2;

  // Datapath widths
  localparam int unsigned FE_W = 8;
  localparam int unsigned FE_FRAC = 2;
  localparam int unsigned EQ_W = 8;
  localparam int unsigned EQ_TAPS = 10;
  localparam int unsigned EQ_MAIN_TAP = 3;
  // Held tap of the reset zone, where a designed tap set has its main cursor
  localparam int unsigned EQ_CURSOR_TAP = EQ_MAIN_TAP + 1;
  localparam int unsigned EQ_HELD_W = 4;
  localparam int unsigned EQ_AMP_W = 8;
  localparam int unsigned EQ_TAP_W = 10;
  localparam int unsigned EQ_TAP_FRAC = 7;
  localparam int unsigned EQ_ACC_W = 24;
  localparam int unsigned EQ_ACC_SHIFT = 14;
  localparam int unsigned EQ_ERROR_W = EQ_W + 3;
  localparam int unsigned EQ_GRAD_W = 22;
  localparam int unsigned TARGET_TAPS = 3;
  localparam int unsigned TARGET_W = 4;
  localparam int unsigned TARGET_SHIFT = 4;
  localparam int unsigned LLR_W = 6;
  localparam int signed LLR_MAX = 31;
  localparam int unsigned FREQ_W = 20;
  localparam int unsigned PHASE_ACC_W = 20;
  localparam int unsigned TIMING_ERROR_W = 18;
  localparam int unsigned GAIN_ERROR_W = 18;

  // Noise-predictive soft detector
  localparam int unsigned NP_PATTERNS = 8;
  localparam int unsigned NP_TAPS = 2;
  localparam int unsigned NP_TAP_W = 8;
  localparam int unsigned NP_TAP_FRAC = 7;
  localparam int unsigned NP_WEIGHT_W = 8;
  localparam int unsigned NP_BIAS_W = 8;
  localparam int unsigned SD_STATES = 16;
  localparam int unsigned SD_ENGINES = 6;
  localparam int unsigned WIN_PAYLOAD = 128;
  localparam int unsigned WIN_WARMUP = 24;
  localparam int unsigned WIN_TAIL = 24;
  localparam int unsigned WIN_SPAN = WIN_WARMUP + WIN_PAYLOAD + WIN_TAIL;

  // Sector format, in bits on the medium
  localparam int unsigned PREAMBLE_BITS = 160;
  localparam int unsigned SYNC_BITS = 32;
  localparam int unsigned GAP_BITS = 160;
  localparam int unsigned DATA_BITS = 38690;
  localparam int unsigned POSTAMBLE_BITS = 24;
  localparam int unsigned SECTOR_BITS =
      PREAMBLE_BITS + SYNC_BITS + GAP_BITS + SYNC_BITS + DATA_BITS + POSTAMBLE_BITS;
  localparam int unsigned SYNC_A_OFFSET = PREAMBLE_BITS;
  localparam int unsigned SYNC_B_OFFSET = PREAMBLE_BITS + SYNC_BITS + GAP_BITS;
  localparam int unsigned DATA_OFFSET = SYNC_B_OFFSET + SYNC_BITS;
  localparam int unsigned GATE_GAP_MIN = 8;

  // Sync marks in the code domain, bit 31 recorded first
  localparam logic [SYNC_BITS-1:0] SYNC_MARK_A = 32'h31EE_6C16;
  localparam logic [SYNC_BITS-1:0] SYNC_MARK_B = 32'hC27B_0352;

  // Framed span kept per sector: last 24 bits of mark B through the postamble
  localparam int unsigned FRAME_LEAD = 24;
  localparam int unsigned FRAME_BITS = FRAME_LEAD + DATA_BITS + POSTAMBLE_BITS;

  // User data and modulation code
  localparam int unsigned AXI_W = 32;
  localparam int unsigned SECTOR_WORDS = 1024;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned USER_BITS = SECTOR_WORDS * AXI_W + CRC_W;
  localparam int unsigned MOD_IN_W = 16;
  localparam int unsigned MOD_OUT_W = 17;
  localparam int unsigned MOD_WORDS = USER_BITS / MOD_IN_W;
  localparam int unsigned CODED_BITS = MOD_WORDS * MOD_OUT_W;

  // Parity placement: blocks of 16 codewords with 2 parity bits after each of the first 15
  localparam int unsigned PARITY_GROUP = 2;
  localparam int unsigned BLOCK_CODEWORDS = 16;
  localparam int unsigned BLOCKS = 128;
  localparam int unsigned BLOCK_BITS =
      BLOCK_CODEWORDS * MOD_OUT_W + (BLOCK_CODEWORDS - 1) * PARITY_GROUP;
  localparam int unsigned TAIL_CODEWORDS = MOD_WORDS - BLOCKS * BLOCK_CODEWORDS;

  // QC-LDPC code
  localparam int unsigned LDPC_Z = 256;
  localparam int unsigned LDPC_ROWS = 15;
  localparam int unsigned LDPC_COLS = 152;
  localparam int unsigned LDPC_INFO_COLS = LDPC_COLS - LDPC_ROWS;
  localparam int unsigned LDPC_N = LDPC_COLS * LDPC_Z;
  localparam int unsigned LDPC_K = LDPC_INFO_COLS * LDPC_Z;
  localparam int unsigned LDPC_SHORTEN = LDPC_K - CODED_BITS;
  localparam int unsigned LDPC_PARITY = LDPC_ROWS * LDPC_Z;
  localparam int unsigned LDPC_COL_W = $clog2(LDPC_COLS);
  localparam int unsigned ITER_W = 6;

  // Sector buffers
  localparam int unsigned SAMPLE_SLOTS = 4;
  localparam int unsigned LLR_SLOTS = 3;
  localparam int unsigned APRIORI_SLOTS = 2;
  localparam int unsigned OUTPUT_SLOTS = 2;
  localparam int unsigned ERASE_RANGES = 16;

  // Zones and sector context
  localparam int unsigned NUM_ZONES = 16;
  localparam int unsigned ZONE_W = 4;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned POS_W = 16;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Soft channel reset length in clocks
  localparam int unsigned CHAN_RESET_CLOCKS = 16;

  typedef enum logic [2:0] {
    RETRY_NORMAL     = 3'd0,
    RETRY_EXTENDED   = 3'd1,
    RETRY_FORCE_SYNC = 3'd2,
    RETRY_FROZEN     = 3'd3,
    RETRY_REDECODE   = 3'd4
  } crz_retry_e;

  typedef enum logic [3:0] {
    RESULT_GOOD          = 4'd0,
    RESULT_UNCORRECTABLE = 4'd1,
    RESULT_SYNC_MISSED   = 4'd2,
    RESULT_OVERRUN       = 4'd3,
    RESULT_UNDERRUN      = 4'd4,
    RESULT_GATE_ERROR    = 4'd5,
    RESULT_GATE_OVERLAP  = 4'd6,
    RESULT_ABORTED       = 4'd7,
    RESULT_LENGTH_ERROR  = 4'd8,
    RESULT_ZONE_NOT_READY = 4'd9,
    RESULT_REDECODE_REFUSED = 4'd10
  } crz_result_e;

  // Per-zone parameters, grouped by the unit that consumes them
  typedef struct packed {
    logic [3:0]                 dc_shift;
    logic signed [7:0]          asym_coef;
    logic [7:0]                 ta_threshold;
    logic [7:0]                 dropout_threshold;
    logic [4:0]                 dropout_length;
    logic [4:0]                 guard_bits;
  } crz_fe_param_t;

  typedef struct packed {
    logic signed [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps;
    logic signed [EQ_TAPS-1:0][EQ_AMP_W-1:0] amp;
    logic [3:0]                              lms_shift;
    logic [EQ_HELD_W-1:0]                    held_tap;
  } crz_eq_param_t;

  typedef struct packed {
    logic signed [TARGET_TAPS-1:0][TARGET_W-1:0] g;
  } crz_target_t;

  typedef struct packed {
    logic [GAIN_CODE_W-1:0] gain_default;
    logic [3:0]             acq_shift;
    logic [3:0]             trk_shift;
    logic [12:0]            acq_level;
    logic [2:0]             acq_ripple;
  } crz_gain_param_t;

  typedef struct packed {
    logic signed [FREQ_W-1:0] freq_default;
    logic [3:0]               kp_acq_shift;
    logic [3:0]               ki_acq_shift;
    logic [3:0]               kp_trk_shift;
    logic [3:0]               ki_trk_shift;
  } crz_timing_param_t;

  typedef struct packed {
    logic signed [NP_TAPS-1:0][NP_TAP_W-1:0] taps;
    logic [NP_WEIGHT_W-1:0]                  weight;
    logic [NP_BIAS_W-1:0]                    bias;
  } crz_np_entry_t;

  typedef struct packed {
    crz_np_entry_t [NP_PATTERNS-1:0] np;
    logic [3:0]                      llr_shift;
  } crz_sd_param_t;

  typedef struct packed {
    logic [5:0] sync_max_distance;
    logic [5:0] sync_min_bits;
    logic [7:0] sync_early;
    logic [7:0] sync_late;
    logic [7:0] preamble_threshold;
  } crz_fmt_param_t;

  typedef struct packed {
    logic [ITER_W-1:0] cap_first;
    logic [ITER_W-1:0] cap_second;
    logic [ITER_W-1:0] cap_first_ext;
    logic [ITER_W-1:0] cap_second_ext;
  } crz_dec_param_t;

  typedef struct packed {
    logic [7:0][PRECOMP_W-1:0] precomp;
  } crz_wr_param_t;

  typedef struct packed {
    crz_fe_param_t     fe;
    crz_eq_param_t     eq;
    crz_target_t       target;
    crz_gain_param_t   gain;
    crz_timing_param_t timing;
    crz_sd_param_t     sd;
    crz_fmt_param_t    fmt;
    crz_dec_param_t    dec;
    crz_wr_param_t     wr;
  } crz_zone_t;

  // Live-path tag that travels beside the samples
  typedef struct packed {
    logic             start;
    logic             bank;
    logic [ZONE_W-1:0] zone;
    crz_retry_e       retry;
  } crz_tag_t;

  // Sector context kept with every captured sector
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [ZONE_W-1:0] zone;
    crz_retry_e        retry;
    crz_target_t       target;
    crz_sd_param_t     sd;
    crz_dec_param_t    dec;
  } crz_ctx_t;

  typedef struct packed {
    logic [POS_W-1:0] first;
    logic [POS_W-1:0] last;
  } crz_erase_range_t;

  // Sector status word on the status stream
  localparam int unsigned STATUS_W = 64;

  typedef struct packed {
    logic [15:0]       corrected_bits;
    logic [13:0]       erased_bits;
    logic [5:0]        local_iters;
    logic [1:0]        global_iters;
    logic              retained;
    crz_result_e       result;
    logic              write;
    logic [ZONE_W-1:0] zone;
    logic [SEQ_W-1:0]  seq;
  } crz_status_t;

  // Read-side sector descriptor from the sector manager to the read output
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [ZONE_W-1:0] zone;
    logic              has_data;
    logic              out_slot;
    crz_result_e       result;
    logic              syndrome_ok;
    logic [1:0]        global_iters;
    logic [5:0]        local_iters;
    logic [13:0]       erased_bits;
    logic [15:0]       corrected_bits;
    logic              retained;
  } crz_desc_t;

  // Loop state readback
  typedef struct packed {
    logic [GAIN_CODE_W-1:0]                  gain_code;
    logic [PHASE_CODE_W-1:0]                 phase_code;
    logic signed [FREQ_W-1:0]                freq;
    logic signed [EQ_TAPS-1:0][EQ_TAP_W-1:0] eq_taps;
    logic signed [7:0]                       dc_offset;
  } crz_loop_state_t;

  // Statistics events from the datapath
  typedef struct packed {
    logic ta_event;
    logic dropout_event;
    logic redecode_refused;
    logic gate_overlap;
  } crz_event_t;

  // Global channel controls from the register block
  typedef struct packed {
    logic eq_adapt;
    logic gain_freeze;
    logic timing_freeze;
    logic dc_freeze;
    logic precomp_enable;
    logic redecode_allowed;
  } crz_global_t;

  // Decoder job and its result
  localparam int unsigned LLR_RD_LATENCY = 2;

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [1:0]        llr_slot;
    logic              out_slot;
    logic              ap_slot;
    logic              second;
    logic              write_ext;
    logic [ITER_W-1:0] cap;
  } crz_dec_job_t;

  typedef struct packed {
    logic [1:0]        llr_slot;
    logic              syndrome_ok;
    logic [ITER_W-1:0] iters;
    logic [15:0]       corrected_bits;
  } crz_dec_done_t;

endpackage
