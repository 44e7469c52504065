/* Read-side bit-exact model */

#ifndef CRZ_MODEL_READ_H
#define CRZ_MODEL_READ_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Every entry point is plain C on fixed-size arrays. From SystemVerilog, declare a sized
 * unpacked array of byte (int8_t), byte unsigned (uint8_t), int (int32_t) or int unsigned
 * (uint32_t) for each array argument, for example
 *
 *   import "DPI-C" function void crz_model_sova_sector(
 *       input byte y[38738], input byte unsigned erase[38738], input byte apriori[38738],
 *       input byte unsigned param[40], output byte llr[38690]);
 *
 * Structures are never passed through DPI. The SV side passes a flat byte image of a
 * parameter set instead, and the *_unpack functions below fill the structure.
 */

/* Sector format */
#define CRZ_PREAMBLE_BITS 160
#define CRZ_SYNC_BITS 32
#define CRZ_GAP_BITS 160
#define CRZ_DATA_BITS 38690
#define CRZ_POSTAMBLE_BITS 24
#define CRZ_SECTOR_BITS 39098
#define CRZ_SYNC_A_OFFSET 160
#define CRZ_SYNC_B_OFFSET 352
#define CRZ_DATA_OFFSET 384
#define CRZ_FRAME_LEAD 24
#define CRZ_FRAME_BITS (CRZ_FRAME_LEAD + CRZ_DATA_BITS + CRZ_POSTAMBLE_BITS)
#define CRZ_FRAME_OFFSET (CRZ_DATA_OFFSET - CRZ_FRAME_LEAD)

/* User data, modulation and parity placement */
#define CRZ_SECTOR_WORDS 1024
#define CRZ_USER_BITS 32800
#define CRZ_MOD_IN_W 16
#define CRZ_MOD_OUT_W 17
#define CRZ_MOD_WORDS 2050
#define CRZ_CODED_BITS 34850
#define CRZ_PARITY_GROUP 2
#define CRZ_BLOCK_CODEWORDS 16
#define CRZ_BLOCKS 128
#define CRZ_BLOCK_BITS 302

/* LDPC code */
#define CRZ_LDPC_Z 256
#define CRZ_LDPC_ROWS 15
#define CRZ_LDPC_COLS 152
#define CRZ_LDPC_INFO_COLS 137
#define CRZ_LDPC_N 38912
#define CRZ_LDPC_K 35072
#define CRZ_LDPC_SHORTEN 222
#define CRZ_LDPC_PARITY 3840

/* Datapath */
#define CRZ_EQ_W 8
#define CRZ_TARGET_TAPS 3
#define CRZ_TARGET_SHIFT 4
#define CRZ_LLR_MAX 31

/* Layout and position maps (read_layout.c) */

/*
 * The maps follow the lifting size of crz_model_ldpc_set_z. A reduced code of size z has a data
 * field of 152 z - shorten bits with the block layout of the sector format cut to z / 2 blocks and
 * the rest of the modulation code after them. At 256 this is the sector format.
 */
int crz_model_data_bits(void);

/* Codeword bit (0..38,911) that carries data-field bit d (0..38,689), or -1 out of range. */
int crz_model_data_to_codeword(int d);

/* Inverse map: data-field bit of each codeword bit, -1 for the shortened bits 0..221. */
void crz_model_codeword_map(int32_t codeword_to_data[CRZ_LDPC_N]);

/* Channel LLR buffer image of one sector: data-field LLRs in codeword order, +31 on 0..221. */
void crz_model_data_to_llr_buffer(const int8_t data_llr[CRZ_DATA_BITS],
                                  int8_t codeword_llr[CRZ_LDPC_N]);

/* Data-field bits (recording order) of a codeword. */
void crz_model_codeword_to_data(const uint8_t codeword[CRZ_LDPC_N], uint8_t data[CRZ_DATA_BITS]);

/* Code bits of a whole sector (preamble through postamble) around its data field. */
void crz_model_sector_code_bits(const uint8_t data[CRZ_DATA_BITS], uint8_t c[CRZ_SECTOR_BITS]);

/* Write precoder x(k) = c(k) xor x(k-1), x(-1) = 0. */
void crz_model_precode(const uint8_t *c, int count, uint8_t *x);

/* Noiseless equalized samples 16 * (g0 a(k) + g1 a(k-1) + g2 a(k-2)), a(-1) = a(-2) = -1. */
void crz_model_ideal_samples(const uint8_t *x, int count, const int8_t g[CRZ_TARGET_TAPS],
                             int8_t *y);

int crz_model_clamp(int value, int low, int high);
int crz_model_sat_llr(int value);

/* NP-SOVA soft detector (read_sova.c) */

#define CRZ_SD_PATTERNS 8
#define CRZ_SD_PAYLOAD 128
#define CRZ_SD_WARMUP 24
#define CRZ_SD_TAIL 24
#define CRZ_SD_SPAN (CRZ_SD_WARMUP + CRZ_SD_PAYLOAD + CRZ_SD_TAIL)
#define CRZ_SD_WINDOWS 303
#define CRZ_SD_PARAM_BYTES 36

typedef struct {
  int8_t taps[2];  /* q0, q1: signed, 7 fraction bits */
  uint8_t weight;
  uint8_t bias;
} crz_sd_np_entry;

typedef struct {
  int8_t g[CRZ_TARGET_TAPS];  /* ctx.target.g, g[0] applies to a(k) */
  crz_sd_np_entry np[CRZ_SD_PATTERNS];
  uint8_t llr_shift;
} crz_sd_param;

/*
 * Byte image of crz_sd_param for DPI (CRZ_SD_PARAM_BYTES bytes): g[0], g[1], g[2], then for
 * pattern p = 0..7 the four bytes taps[0], taps[1], weight, bias, then llr_shift.
 */
void crz_model_sd_param_unpack(const uint8_t image[CRZ_SD_PARAM_BYTES], crz_sd_param *param);

/* Window w (0..302): length N (176, or 82 for the last) and payload P (128, or 34). */
int crz_model_sova_window_length(int window);
int crz_model_sova_window_payload(int window);

/*
 * Branch metric bm of local position t and five-bit branch 16 x(t) + 8 x(t-1) + 4 x(t-2) +
 * 2 x(t-3) + x(t-4), known-bit forcing included. y, erase and apriori are the window's own
 * samples (index t); apriori is 0 on the live pass.
 */
int crz_model_sova_branch_metric(int window, int t, int branch, const int8_t *y, const uint8_t *erase,
                                 const int8_t *apriori, const crz_sd_param *param);

/*
 * One window from its own N samples. llr receives the P payload LLRs (data bits 128w on);
 * decision (may be 0) receives the decided code bits of the same positions. apriori is 0 on
 * the live pass; otherwise it is read at data positions only.
 */
void crz_model_sova_window(int window, const int8_t *y, const uint8_t *erase, const int8_t *apriori,
                           const crz_sd_param *param, int8_t *llr, uint8_t *decision);

/*
 * Whole sector from the frame (frame sample f is index f, data bit 0 is frame sample 24).
 * apriori is indexed by frame sample and is 0 for the live pass.
 */
void crz_model_sova_sector(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                           const int8_t *apriori, const crz_sd_param *param, int8_t llr[CRZ_DATA_BITS]);

/* DPI forms of the two entry points above, with the parameter byte image; replay = 0 ignores apriori. */
void crz_model_sova_sector_image(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                                 const int8_t apriori[CRZ_FRAME_BITS], int replay,
                                 const uint8_t image[CRZ_SD_PARAM_BYTES], int8_t llr[CRZ_DATA_BITS]);
void crz_model_sova_window_image(int window, const int8_t y[CRZ_SD_SPAN], const uint8_t erase[CRZ_SD_SPAN],
                                 const int8_t apriori[CRZ_SD_SPAN], int replay,
                                 const uint8_t image[CRZ_SD_PARAM_BYTES], int8_t llr[CRZ_SD_PAYLOAD]);

/* Live read path: front end, equalizer, FDTS and loops, clock by clock (read_live.c) */

#define CRZ_MAX_LANES 8
#define CRZ_EQ_TAPS 10
#define CRZ_RETRY_FROZEN 3
#define CRZ_LIVE_BANK_WORDS 33
#define CRZ_LIVE_OUT_WORDS 104

typedef struct {
  uint8_t start;
  uint8_t bank;
  uint8_t zone;
  uint8_t retry;
} crz_live_tag;

/* One clock of a sample or decision stream; x and restart are used on the decision stream only */
typedef struct {
  uint8_t valid;
  int16_t data[CRZ_MAX_LANES];
  uint8_t erase[CRZ_MAX_LANES];
  uint8_t x[CRZ_MAX_LANES];
  crz_live_tag tag;
  uint8_t restart;
} crz_live_lanes;

/* Sync search fields of a zone (read by the format unit and, for acq.sync, the loop model) */
typedef struct {
  int sync_max_distance;
  int sync_min_bits;
  int sync_early;
  int sync_late;
  int preamble_threshold;
} crz_fmt_param;

/* The zone fields that the live units read (crz_fe_param_t, eq.taps, target, loops) */
typedef struct {
  uint8_t dc_shift;
  int8_t asym_coef;
  uint8_t ta_threshold;
  uint8_t dropout_threshold;
  uint8_t dropout_length;
  uint8_t guard_bits;
  int16_t eq_taps[CRZ_EQ_TAPS];
  int8_t target[CRZ_TARGET_TAPS];
  uint8_t gain_default;
  int32_t freq_default;
  uint8_t gain_acq_shift;
  uint8_t gain_trk_shift;
  uint16_t gain_acq_level;
  uint8_t gain_acq_ripple;
  uint8_t kp_acq_shift;
  uint8_t ki_acq_shift;
  uint8_t kp_trk_shift;
  uint8_t ki_trk_shift;
  crz_fmt_param fmt;
  uint8_t lms_shift;
  uint8_t held_tap;             /* the EQ_HELD_TAP field, 0..15 */
  int8_t eq_amp[CRZ_EQ_TAPS];
} crz_live_bank;

typedef struct {
  crz_live_bank bank[2];
  uint8_t dc_freeze;
  uint8_t gain_freeze;
  uint8_t timing_freeze;
  uint8_t chan_rst;
  uint8_t eq_adapt;
} crz_live_cfg;

typedef struct {
  uint8_t rst_n;
  uint8_t valid;
  int8_t adc[CRZ_MAX_LANES];
  uint8_t erase[CRZ_MAX_LANES];
  crz_live_tag tag;
  /* bank and retry mode of the next read gate, as the gain loop sees them in this clock */
  uint8_t next_bank;
  uint8_t next_retry;
} crz_live_input;

typedef struct {
  crz_live_lanes fe;
  crz_live_lanes eq;
  crz_live_lanes dec;
  uint8_t ta_flag;
  uint8_t ta_event;
  uint8_t dropout_event;
  int8_t dc_offset;
  uint8_t gain_code;
  uint8_t phase_code;
  int32_t freq;
  int16_t taps[CRZ_EQ_TAPS];
} crz_live_output;

/* Gain and timing loops with the preamble acquisition (read_loops.c) */

#define CRZ_LOOP_RING 64
#define CRZ_LOOP_SYNC_BITS 1024
#define CRZ_LOOP_LEVEL_CLOCKS 16
#define CRZ_LOOP_STORE 16
#define CRZ_LOOP_CLEAN_CLOCKS 128

typedef struct {
  uint8_t ok;
  int32_t timing_error;
  int32_t gain_error;
  uint8_t kp;
  uint8_t ki;
  uint8_t gain_shift;
} crz_loop_update;

typedef struct {
  /* loop registers */
  uint32_t phase;
  int32_t freq_integrator;
  int32_t correction;
  int32_t applied;
  uint32_t gain;
  uint8_t held_code;
  uint8_t track;
  uint8_t sector_frozen;
  int gear_left;
  int gear_seen;
  long adc_starts;
  long dec_starts;

  /* acquisition of the last sector started on adc */
  long start;
  uint8_t start_bank;
  uint8_t measuring;
  long acq_end;
  int32_t freq_zone;

  /* coarse window: end, angle, applied-phase average, channel phase, gain code, scaled sums */
  long coarse_end;
  long fit_last;
  int32_t coarse_tau;
  int32_t coarse_mean;
  int32_t coarse_phase;
  int32_t coarse_gain;
  int64_t scaled_i;
  int64_t scaled_q;

  /* phase turn toward the nearer bit centre from the coarse sums, and its clock */
  long turn_clock;
  int32_t turn;

  /* fit sums, the frequency estimate and the prediction o_p by adc clock */
  int64_t fit_sum;
  int64_t fit_moment;
  int64_t fit_freq;
  int64_t predicted[CRZ_LOOP_RING];
  int64_t fit_observed[CRZ_LOOP_RING];
  int64_t fit_rejected[CRZ_LOOP_RING];
  uint8_t fit_counted[CRZ_LOOP_RING];

  /* second fit pass: clean clocks since the start with their channel phase, energy and clock,
     and the sums over the accepted clocks */
  int32_t store_phase[CRZ_LOOP_STORE];
  int16_t store_energy[CRZ_LOOP_STORE];
  long store_clock[CRZ_LOOP_STORE];
  int store_count;
  uint8_t clean_seen[CRZ_LOOP_CLEAN_CLOCKS];
  long coarse_energy;
  int64_t refit_count;
  int64_t refit_time;
  int64_t refit_square;
  int64_t refit_sum;
  int64_t refit_moment;
  long refit_load;
  int32_t refit_value;

  /* gain start: sum and count of the window values, load clock, single late window */
  int64_t gain_sum;
  int gain_count;
  long gain_load;
  long gain_late_load;
  int32_t gain_late_value;

  /* adc history by clock: clock sums, flags, and the U and gain code visible in the clock */
  int16_t sum_i[CRZ_LOOP_RING];
  int16_t sum_q[CRZ_LOOP_RING];
  int16_t sum_e[CRZ_LOOP_RING];
  int16_t sum_r[CRZ_LOOP_RING];
  int16_t group_e[CRZ_LOOP_RING][CRZ_MAX_LANES / 4];
  int16_t first_i[CRZ_LOOP_RING];
  int16_t first_q[CRZ_LOOP_RING];
  uint8_t flagged[CRZ_LOOP_RING];
  uint8_t railed[CRZ_LOOP_RING];
  uint8_t unshaped[CRZ_LOOP_RING];
  int32_t applied_seen[CRZ_LOOP_RING];
  uint8_t gain_seen[CRZ_LOOP_RING];

  /* decision-directed updates by dec clock, applied five clocks later */
  crz_loop_update update[CRZ_LOOP_RING];

  /* lanes with a level in the last valid dec clocks, for the timing-error doubling */
  uint8_t level_lanes[CRZ_LOOP_LEVEL_CLOCKS];
  int level_slot;
  long level_sum;

  /* previous dec clock */
  uint8_t previous_valid;
  uint8_t previous_x[3];
  int16_t previous_y;
  uint8_t previous_erase;
  long dec_start;

  /* sync search of the dec sector, for acq.sync */
  uint8_t sync_x[CRZ_LOOP_SYNC_BITS];
  uint8_t sync_erase[CRZ_LOOP_SYNC_BITS];
  uint8_t sync_restart[CRZ_LOOP_SYNC_BITS];
  int sync_count;
  uint8_t sync_open;
  uint8_t sync_retry;
  crz_fmt_param sync_param;
  long sync_clock;
} crz_loops;

/* Reset state: phase 0, frequency 0, gain code 128, acquire mode */
void crz_loops_reset(crz_loops *loops);

/*
 * One clock of a soft reset: the reset state, but with the phase moved toward 0 by the shorter
 * way by at most 2 x LANES codes
 */
void crz_loops_chan_reset(crz_loops *loops, int lanes);

/* Level L(M) in 1/8 gain code of a window with these I and Q sums, as the estimator reads it */
int crz_loops_level(long sum_i, long sum_q);

/* Level term, in 1/8 gain code, that takes a ripple of acq_ripple codes out of a window at phase tau */
int crz_loops_ripple(int acq_ripple, int32_t tau);

/* ADC code as the acquisition tap reads it */
int crz_loops_tap(int code);

/*
 * One clock. in is the adc interface of the clock, flag the raw defect flag of each of its
 * samples (valid low, erase, or the front end's asperity or dropout hit before widening), dec
 * the decision stream of the same clock. out receives gain_code, phase_code and freq as
 * visible in the clock.
 */
void crz_loops_step(crz_loops *loops, int lanes, long clock, const crz_live_cfg *cfg,
                    const crz_live_input *in, const uint8_t *flag, const crz_live_lanes *dec,
                    crz_live_output *out);

/* Phase in 2^-20 T and level in 1/8 gain code of the estimator, from the I and Q sums of a window */
void crz_loops_estimate(long sum_i, long sum_q, int32_t *tau, int32_t *level);

typedef struct crz_live crz_live;

/* Equalizer tap accumulators and LMS adaptation (read_lms.c) */

#define CRZ_EQ_ACC_W 24
#define CRZ_EQ_ACC_SHIFT 14
#define CRZ_LMS_LATENCY 8
#define CRZ_LMS_STAGES (CRZ_LMS_LATENCY + 1)
#define CRZ_LMS_RING 1024

typedef struct {
  int32_t acc[CRZ_EQ_TAPS];
  int32_t step[CRZ_LMS_STAGES][CRZ_EQ_TAPS];
  uint8_t step_valid[CRZ_LMS_STAGES];
  uint8_t start;
  uint8_t count;
  uint8_t previous_x[2];  /* lanes LANES-1 and LANES-2 of the previous decision clock */
  int16_t sample[CRZ_LMS_RING];
  uint8_t usable[CRZ_LMS_RING];
} crz_lms;

/*
 * Both calls are made once per clock, crz_lms_fe with the equalizer's fe input before the
 * filter and crz_lms_dec with the FDTS output after it. crz_lms_fe returns the taps output
 * and the taps that multiply this clock's samples; crz_lms_dec applies the step of eight clocks
 * earlier and computes this clock's. A reset clears the whole structure.
 */
void crz_lms_fe(crz_lms *lms, const crz_live_cfg *cfg, const crz_live_lanes *fe, int lanes, long clock,
                int16_t readback[CRZ_EQ_TAPS], int16_t in_force[CRZ_EQ_TAPS]);
void crz_lms_dec(crz_lms *lms, const crz_live_cfg *cfg, const crz_live_lanes *dec, int lanes, long clock);

/* Front-end latency in clocks: 9 at 8 lanes, 15 at 4 lanes. */
int crz_model_fe_latency(int lanes);

/*
 * The live model holds the state of the front end, equalizer, FDTS and loop units. Each call
 * of crz_live_step is one clock: it takes that clock's ADC port inputs (adc qualified by
 * valid, with the tag of the gate) and the configuration in force, and returns what the units
 * drive in the same clock (fe, eq and dec streams, dc_offset and the loop codes). rst_n low or
 * chan_rst high clears the state.
 */
crz_live *crz_live_new(int lanes);
void crz_live_free(crz_live *live);
void crz_live_reset(crz_live *live);
void crz_live_step(crz_live *live, const crz_live_cfg *cfg, const crz_live_input *in, crz_live_output *out);

/*
 * DPI form. A bank image holds, in order: dc_shift, asym_coef, ta_threshold,
 * dropout_threshold, dropout_length, guard_bits, eq taps t0..t9, target g0..g2, gain_default,
 * freq_default, lms_shift, the held tap field and the amplitude vector u0..u9. tag is start,
 * bank, zone, retry. crz_live_set_adapt sets
 * cfg.glb.eq_adapt for the following clocks. result holds three streams of 29 words (fe at
 * 0, eq at 29, dec at 58: valid, data[8], erase[8], x[8], tag start, bank, zone, retry), then
 * ta_flag (87), ta_event, dropout_event, dc_offset, gain_code, phase_code, freq (93) and the
 * equalizer taps t0..t9 (94..103).
 */
int crz_live_open(int lanes);
void crz_live_close(int h);
void crz_live_bank_unpack(const int32_t image[CRZ_LIVE_BANK_WORDS], crz_live_bank *bank);
int crz_live_set_bank(int h, int bank, const int32_t image[CRZ_LIVE_BANK_WORDS]);
int crz_live_set_adapt(int h, int eq_adapt);
int crz_live_clock(int h, int rst_n, int chan_rst, int dc_freeze, int valid, const int32_t tag[4],
                   const int8_t adc[CRZ_MAX_LANES], const uint8_t erase[CRZ_MAX_LANES],
                   int32_t result[CRZ_LIVE_OUT_WORDS]);

/* Format unit, one read gate at a time (read_format.c) */

#define CRZ_FORMAT_MAX_BITS 65536
#define CRZ_ERASE_RANGES 16
#define CRZ_RETRY_FORCE_SYNC 2

#define CRZ_RESULT_GOOD 0
#define CRZ_RESULT_UNCORRECTABLE 1
#define CRZ_RESULT_SYNC_MISSED 2
#define CRZ_RESULT_OVERRUN 3
#define CRZ_RESULT_GATE_ERROR 5
#define CRZ_RESULT_ABORTED 7

typedef struct {
  int preamble;        /* bit P of the preamble detection, -1 without one */
  int sync_a;          /* matched end position of mark A, or -1 */
  int sync_b;          /* matched end position of mark B, or -1 */
  int window_b_last;   /* last position of window B */
  int frame_start;     /* framing position F, or -1 */
  int frame_bits;      /* frame bits received */
  int result;          /* CRZ_RESULT_GOOD (frame completed), SYNC_MISSED or GATE_ERROR */
  int has_data;
  int captured_partial; /* gate fell during the frame */
  int erased_bits;
  int range_count;
  int range_first[CRZ_ERASE_RANGES];
  int range_last[CRZ_ERASE_RANGES];
} crz_fmt_result;

/*
 * One read gate from its decisions x(b) and erasure bits, b = 0 at lane 0 of the start clock,
 * count bits in all. restart(b) is 1 at lane 0 of the clock that carries dec.restart, and the
 * pointer may be NULL when no clock does. Slot refusal (OVERRUN) is the manager's and is not
 * modelled here. The frame of a completed sector is sector bits F .. F + 38,737.
 */
void crz_model_format_sector(const uint8_t *x, const uint8_t *erase, const uint8_t *restart, int count,
                             const crz_fmt_param *param, int retry, crz_fmt_result *result);

/* LDPC code and decoder (read_ldpc.c) */

typedef struct {
  int layers;          /* layer updates completed */
  int iterations;      /* done.iters: layers / 15 rounded up */
  int syndrome_ok;
  int corrected_bits;  /* over all 38,912 bits */
} crz_ldpc_result;

/*
 * Lifting size of the code that the functions below use, the product's 256 by default. A
 * reduced size z (a power of two from 8 to 256) keeps the base matrix and takes every shift
 * modulo z, with CRZ_LDPC_SHORTEN * z / 256 known zeros. Arrays keep their full size and only the
 * first 152 * z entries are used. Returns -1 and keeps the size for any other z.
 */
int crz_model_ldpc_set_z(int z);
int crz_model_ldpc_z(void);
int crz_model_ldpc_shorten(void);

/*
 * Layered normalized min-sum decode of one job. llr holds the channel LLR buffer image (bits
 * 0..221 are taken as known zeros whatever it holds). cap is the iteration cap (0 counts as 1).
 * max_layers >= 0 ends the job after that many layer updates, as a stop does; -1 runs to the
 * early stop or the cap. decision receives the hard decisions and ext (may be 0) the extrinsic
 * LLRs of every codeword bit.
 */
void crz_model_ldpc_decode_layers(const int8_t llr[CRZ_LDPC_N], int cap, int max_layers,
                                  uint8_t decision[CRZ_LDPC_N], int8_t ext[CRZ_LDPC_N], crz_ldpc_result *result);

/* The same without a stop; second (a replayed pass) decodes the same way. */
void crz_model_ldpc_decode(const int8_t llr[CRZ_LDPC_N], int cap, int second, uint8_t decision[CRZ_LDPC_N],
                           int8_t ext[CRZ_LDPC_N], crz_ldpc_result *result);

/* DPI form: info receives iterations, syndrome_ok, corrected_bits and layers. */
int crz_ldpc_decode_dpi(const int8_t llr[CRZ_LDPC_N], int cap, int max_layers, uint8_t decision[CRZ_LDPC_N],
                        int8_t ext[CRZ_LDPC_N], int32_t info[4]);

/* Number of unsatisfied checks of a codeword (bits 0..38,911, one per byte). */
int crz_model_ldpc_syndrome_weight(const uint8_t codeword[CRZ_LDPC_N]);

/* Fills the parity bits 35,072..38,911 of codeword from its information bits. */
void crz_model_ldpc_encode_ref(uint8_t codeword[CRZ_LDPC_N]);

/* Whole read channel, ADC port to sector results (read_chain.c) */

#define CRZ_ZONE_WORDS 64
#define CRZ_RETRY_EXTENDED 1
#define CRZ_RETRY_REDECODE 4
#define CRZ_RESULT_REDECODE_REFUSED 10

typedef struct {
  uint8_t zone;
  crz_live_bank live;
  crz_sd_param sd;
  crz_fmt_param fmt;
  int cap_first;
  int cap_second;
  int cap_first_ext;
  int cap_second_ext;
} crz_read_zone;

/* Data bits added on each side of an erasure range before the LLRs inside are zeroed */
#define CRZ_ERASE_GUARD 8

/* Erasure ranges of a framed sector, in data bits, both ends inclusive */
typedef struct {
  int count;
  int first[CRZ_ERASE_RANGES];
  int last[CRZ_ERASE_RANGES];
} crz_read_ranges;

typedef struct {
  int seq;
  int zone;
  int bits;            /* decisions received during the gate */
  int frame_start;
  int sync_a;
  int sync_b;
  int result;          /* format outcome, or the decode outcome of a framed sector */
  int has_data;
  int syndrome_ok;
  int global_iters;
  int local_iters;
  int first_iters;
  int erased_bits;
  int corrected_bits;
  int retained;
  int final;           /* the schedule has settled the result */
  int stopped;         /* a pass was cut at its stop time, so iterations and data are not bit exact */
  int redecode;        /* the result of a re-decode of the retained sector */
  int plain_iters;     /* first pass without the erasure pointers */
  int plain_ok;
  int grant;           /* model clocks */
  int final_clock;
  int second_budget;   /* clocks from the start of the second-pass iterations to the stop time */
  crz_read_ranges ranges;
  int8_t frame_y[CRZ_FRAME_BITS];
  uint8_t frame_erase[CRZ_FRAME_BITS];
  uint8_t codeword[CRZ_LDPC_N];
} crz_read_sector;

typedef struct crz_read_model crz_read_model;

/* Zone table words (the register map's 64-word zone layout) to the read-side parameters. */
void crz_model_zone_unpack(const uint32_t words[CRZ_ZONE_WORDS], int zone, crz_read_zone *image);

/* Register reset values of a zone (64 words, words 30 and up zero). */
void crz_model_zone_defaults(uint32_t words[CRZ_ZONE_WORDS]);

/*
 * Zone for the test channel at a user density and SNR: register defaults, with the factory
 * equalizer from the floating-point model's least-squares design toward target (0 or all zero
 * lets the design pick the target) and the gain default and acquisition level that follow from
 * it. Returns the design's delay (3 keeps every tap), or -1 when
 * the design fails or its largest tap, the main cursor, is not t4.
 */
int crz_model_design_zone(double user_density, double snr_db, const int target[CRZ_TARGET_TAPS], int seed,
                          uint32_t words[CRZ_ZONE_WORDS]);

/*
 * Zone for the ideal PR4 channel at adc_scale ADC steps per unit of readback: the reference
 * zone's other fields, one tap of 256 on t3 (held), gain_default 128 and the acquisition level
 * of that readback. Returns -1 when the reference design fails.
 */
int crz_model_design_zone_pr4(double adc_scale, int seed, uint32_t words[CRZ_ZONE_WORDS]);

/*
 * The same design for a zone that loads the ADC to 28 codes per unit of readback: amplitude
 * thresholds scaled by 1.75, taps for a gain of 1.758 (code 177) and llr_shift 2 lower. Its taps
 * are those of the floating-point LMS under a zero-forcing AGC, where the reference design takes
 * the least-squares ones. Both designs set gain_default to the zero-forcing level of their taps
 * and acq_level to the preamble level at that code. Returns -1 also when the main cursor is not
 * on t4.
 */
int crz_model_design_zone_loaded(double user_density, double snr_db, const int target[CRZ_TARGET_TAPS], int seed,
                                 uint32_t words[CRZ_ZONE_WORDS]);

/*
 * Narrow Lorentzian (PW50 of 2.0 channel bits) on channel handle chan, with its zone: fixed taps
 * toward [3, 0, -3] held on t4, the other fields at their reset values, and gain_default,
 * acq_ripple and acq_level by the zone gain rule on the noise-free channel. Gives the channel's
 * ADC steps per unit of readback, and returns -1 when a channel parameter is refused or the
 * largest tap is not t4.
 */
int crz_model_narrow_channel(int chan, int seed, uint32_t words[CRZ_ZONE_WORDS], double *adc_scale);

/*
 * Channel LLR buffer image of one detector pass. ext (codeword order) is the extrinsic of the
 * previous decoder pass, or 0 for a pass without a-priori input. Inside every erasure range,
 * widened by CRZ_ERASE_GUARD and clipped to the data field, the channel LLRs and the
 * a-priori values are zero.
 */
void crz_model_detect_pass(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                           const int8_t *ext, const crz_read_zone *zone, const crz_read_ranges *ranges,
                           int8_t channel[CRZ_LDPC_N]);

/*
 * Decodes one frame as the soft detector, sector manager and decoder do, without the schedule.
 * global_iters = 2 runs the replay and the second pass when the first pass fails. stop_layers >= 0
 * ends the final pass after that many layer updates (a deadline stop), -1 leaves the caps alone.
 * ranges may be 0 for a sector without erasure pointers.
 */
void crz_model_decode_frame(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                            const crz_read_zone *zone, const crz_read_ranges *ranges, int retry, int global_iters,
                            int stop_layers, crz_read_sector *sector);

/* User words of a decoded codeword through the write model's modulation decoder; returns the CRC check. */
int crz_model_sector_words(const uint8_t codeword[CRZ_LDPC_N], uint32_t words[CRZ_SECTOR_WORDS]);

/*
 * The read model runs the live model in lockstep with the design, one call per clock with the
 * ADC samples and the qualified read gate (valid, start, bank, retry). When a gate's decision
 * stream ends, the sector is framed and handed to a clock-level schedule of the sector manager,
 * replay detector, decoder and read output, which settles its result. Results are queued in
 * descriptor order and a result is ready once it is final. The clocks of the schedule follow the
 * specification's constants, so a result that depends on a stop time is flagged as not bit
 * exact. A hard reset numbers the gates from 0 again and frees the retained slot; a soft reset
 * keeps both, because the page says only that it keeps the registers.
 */
crz_read_model *crz_read_model_new(int lanes);
void crz_read_model_free(crz_read_model *model);
void crz_read_model_set_zone(crz_read_model *model, int bank, const crz_read_zone *zone);

/*
 * Bank and retry mode that a read gate rising now would take, held until the next call. The gain
 * loop returns to that bank's default, or to its held code for RETRY_FROZEN, between gates.
 */
void crz_read_model_set_next(crz_read_model *model, int bank, int retry);
void crz_read_model_set_retained(crz_read_model *model, int retained);

/* LLR slots of the schedule, 3 by default. Returns -1 and keeps the count outside 1 to 3. */
int crz_read_model_set_llr_slots(crz_read_model *model, int slots);
void crz_read_model_clock(crz_read_model *model, int rst_n, int chan_rst, int valid, int start, int bank,
                          int retry, const int8_t *adc, crz_live_output *out);

/* Read-data port ready of the coming clock, which paces the output model (1 when never called). */
void crz_read_model_port(crz_read_model *model, int tready);

/*
 * Re-decode command with CONTROL.REDECODE_ALLOWED, the sequence number, RETRY.MODE and the zone
 * of the bank that the next read gate would take. Returns 1 when the model accepts it and 0 when
 * it is refused.
 */
int crz_read_model_redecode(crz_read_model *model, int seq, int allowed, int retry, const crz_read_zone *zone);

/* Retained-slot state: bit 0 retained, bit 1 re-decode running, bits 31:16 the sequence number. */
int crz_read_model_retain_status(const crz_read_model *model);

/*
 * Read statuses dropped since the last hard reset. A record that arrives while the manager's
 * descriptor queue holds 16 entries is dropped with its sector and never appears in the results.
 */
int crz_read_model_status_lost(const crz_read_model *model);

/*
 * Runs the final decoder pass of the last result popped again for the given number of layer
 * updates (-1 for the model's own count), as the decoder page allows for a stopped job, and
 * writes its hard decisions. Returns 0 when that result had no data.
 */
int crz_read_model_rerun(const crz_read_model *model, int layers, crz_ldpc_result *result, uint8_t *decision);

int crz_read_model_pending(const crz_read_model *model);
const crz_read_sector *crz_read_model_peek(const crz_read_model *model);
void crz_read_model_pop(crz_read_model *model);

/*
 * DPI form. crz_read_clock returns the number of final results queued. crz_read_next pops the
 * oldest: status[0] and status[1] are the low and high halves of the expected crz_status_t,
 * words the expected read data, and info holds has_data, syndrome_ok, crc_ok, frame_start,
 * sync_a, sync_b, decision bits, first-pass iterations, stopped, re-decode, first-pass
 * iterations and syndrome without the erasure pointers, grant clock, final clock, second-pass
 * budget and range count. It returns 1, or 0 when no final result is queued. crz_read_hold
 * sets cfg.glb.gain_freeze and timing_freeze for the following clocks.
 */
int crz_read_open(int lanes);
void crz_read_close(int h);
int crz_read_set_zone(int h, int bank, const uint32_t words[CRZ_ZONE_WORDS], int zone);
int crz_read_set_next(int h, int bank, int retry);
int crz_read_clock(int h, int rst_n, int chan_rst, int valid, int start, int bank, int retry, const int8_t *adc);
void crz_read_port(int h, int tready);
void crz_read_hold(int h, int gain_freeze, int timing_freeze);
int crz_read_redecode(int h, int seq, int allowed, int retry, const uint32_t words[CRZ_ZONE_WORDS], int zone);
int crz_read_retain_status(int h);
int crz_read_status_lost(int h);
int crz_read_next(int h, uint32_t status[2], uint32_t words[CRZ_SECTOR_WORDS], int32_t info[16]);

/*
 * crz_read_model_rerun in DPI form: info receives iterations, syndrome_ok, corrected_bits and
 * layers, and words the user words of the decisions.
 */
int crz_read_rerun(int h, int layers, int32_t info[4], uint32_t words[CRZ_SECTOR_WORDS]);

/* Loop codes of the last clock: gain_code, phase_code and freq */
int crz_read_loops(int h, int32_t state[3]);

/* Read output (read_output.c) */

/* Standard reflected CRC-32 (0x04C11DB7, init and final xor 0xFFFFFFFF). */
uint32_t crz_model_read_crc32(const uint8_t *bytes, int count);

/* User bit stream u (32,800 bits, bytes LSB first) to the 1,024 AXI words and the stored CRC. */
void crz_model_user_to_words(const uint8_t u[CRZ_USER_BITS], uint32_t words[CRZ_SECTOR_WORDS],
                             uint32_t *stored_crc);

/* 1 when the CRC over the 4,096 bytes of words equals stored_crc. */
int crz_model_read_crc_ok(const uint32_t words[CRZ_SECTOR_WORDS], uint32_t stored_crc);

/* Self-checks (read_selfcheck.c) */

/* Runs every read-model self-check with the given seed, printing progress; returns failures. */
int crz_model_read_selfcheck(int seed);

#ifdef __cplusplus
}
#endif

#endif
