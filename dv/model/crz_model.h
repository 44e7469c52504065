/* Cierzo-RDC reference models */

#ifndef CRZ_MODEL_H
#define CRZ_MODEL_H

#include <stdint.h>

#include "crz_model_read.h"

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Calling pattern from SystemVerilog. Arrays are sized unpacked arrays: byte for int8_t,
 * byte unsigned for uint8_t, int unsigned for uint32_t. A C function that takes a count reads
 * exactly that many elements, so the SV array only has to be at least that long. The channel
 * is reached through a small integer handle, and its parameters are set by name, for example
 *
 *   import "DPI-C" function int crz_chan_open(input int track_bits, input int lanes,
 *                                             input int seed);
 *   import "DPI-C" function int crz_chan_set(input int h, input string name, input real v);
 *   import "DPI-C" function void crz_chan_clock(input int h, input int gain_code,
 *                                               input int phase_code, output byte adc[8]);
 *
 * dv/tb/crz_tb_dpi_pkg.sv holds every import.
 */

/* Random numbers (xoshiro256**, Gaussian by the polar method) */

typedef struct {
  uint64_t s[4];
  int spare_valid;
  double spare;
} crz_rng;

void crz_rng_seed(crz_rng *rng, uint64_t seed);
uint64_t crz_rng_next(crz_rng *rng);
double crz_rng_uniform(crz_rng *rng);
double crz_rng_gauss(crz_rng *rng);

/* Head, medium and AFE (chan_medium.c) */

/* User bits and data-field bits of a sector, which set the code rate for the density */
#define CRZ_CHAN_USER_BITS 32768
#define CRZ_CHAN_DATA_BITS 38690

/* Reference user density Du = PW50 / user bit period */
#define CRZ_CHAN_DU_REF 2.0

/* An SNR at or above this value turns the additive noise off */
#define CRZ_CHAN_SNR_OFF 200.0

/* ADC LSBs per unit isolated step peak at the nominal gain code */
#define CRZ_CHAN_ADC_SCALE 16.0
#define CRZ_CHAN_GAIN_NOMINAL 128
#define CRZ_CHAN_CODE_LATENCY 2

#define CRZ_SHAPE_LORENTZIAN 0
#define CRZ_SHAPE_MR 1
#define CRZ_SHAPE_PR4 2

typedef struct {
  double user_density;    /* Du */
  int shape;              /* CRZ_SHAPE_* */
  double mr_ratio;        /* MR shape: trailing to leading half width */
  double snr_db;          /* peak of isolated step over RMS noise in 0..1/PW50 */
  double jitter_position; /* RMS transition position jitter, in T */
  double jitter_width;    /* RMS transition width jitter, as a fraction of PW50 */
  double nlts1;           /* earlier shift of a transition that follows one at k-1, in T */
  double nlts2;           /* earlier shift when the previous transition is at k-2, in T */
  double partial_erasure; /* amplitude loss per transition in an adjacent bit */
  double mr_asymmetry;    /* coefficient of the quadratic readback term */
  double ppm;             /* sample spacing is (1 + ppm * 1e-6) T */
  double gain_error_db;   /* AFE gain error */
  double adc_scale;       /* ADC LSBs per unit readback at the nominal gain code */
  double read_offset;     /* sampling instant offset, in T */
  double noise_rms;       /* per-sample RMS noise in readback units, in place of snr_db if > 0 */
} crz_chan_param;

typedef struct crz_chan crz_chan;

void crz_chan_default(crz_chan_param *param);
double crz_chan_code_rate(void);
double crz_chan_pw50_for(double user_density);
double crz_chan_sigma_for(double snr_db, double pw50);
int crz_chan_quantize(double value);

/* Pointer interface for C callers */
crz_chan *crz_chan_new(const crz_chan_param *param, int track_bits, int lanes, uint64_t seed);
void crz_chan_free(crz_chan *chan);
void crz_chan_configure(crz_chan *chan, const crz_chan_param *param);
const crz_chan_param *crz_chan_get_param(const crz_chan *chan);
double crz_chan_pw50_ptr(const crz_chan *chan);
double crz_chan_sigma_ptr(const crz_chan *chan);
int crz_chan_write_ptr(crz_chan *chan, int position, int count, const uint8_t *nrz,
                       const uint8_t *precomp);
int crz_chan_bit_ptr(const crz_chan *chan, int position);
void crz_chan_erase_ptr(crz_chan *chan);
int crz_chan_add_defect_ptr(crz_chan *chan, int position, int length, double depth);
int crz_chan_add_asperity_ptr(crz_chan *chan, int position, double amplitude, int decay_bits);
void crz_chan_clear_events_ptr(crz_chan *chan);
double crz_chan_analog_ptr(const crz_chan *chan, double t);
double crz_chan_noise_ptr(crz_chan *chan);
double crz_chan_sample_time_ptr(const crz_chan *chan, long sample, double phase);
/*
 * Call crz_chan_clock once per DUT clock with the codes the DUT drives in that clock. It
 * returns the ADC samples of that same clock, which use the codes of two calls earlier
 * (nominal codes before any). A testbench that reads the codes and drives adc_data in the
 * same half cycle (at the falling edge) matches the port timing.
 */
void crz_chan_read_begin_ptr(crz_chan *chan, double position);
void crz_chan_clock_ptr(crz_chan *chan, int gain_code, int phase_code, double *analog,
                        int8_t *adc);

/*
 * Sampling instants. crz_chan_instant_ptr returns the track time of a sample counted from the
 * last crz_chan_read_begin, or NaN once it is more than 131,072 samples old or not yet taken.
 * crz_chan_next_instant_ptr is the instant of lane 0 of the next crz_chan_clock call, whose
 * phase code is already known. crz_chan_timing_error gives instant minus the nearest bit
 * centre, in -0.5 .. 0.5 T.
 */
long crz_chan_samples_ptr(const crz_chan *chan);
double crz_chan_instant_ptr(const crz_chan *chan, long sample);
double crz_chan_next_instant_ptr(const crz_chan *chan);
double crz_chan_timing_error(double instant);

/* Handle interface for DPI; every function returns -1 (or 0.0) for a bad handle */
int crz_chan_open(int track_bits, int lanes, int seed);
void crz_chan_close(int h);
crz_chan *crz_chan_handle(int h);
int crz_chan_set(int h, const char *name, double value);
int crz_chan_write(int h, int position, int count, const uint8_t *nrz, const uint8_t *precomp);
int crz_chan_bit(int h, int position);
int crz_chan_add_defect(int h, int position, int length, double depth);
int crz_chan_add_asperity(int h, int position, double amplitude, int decay_bits);
void crz_chan_clear_events(int h);
void crz_chan_read_begin(int h, double position);
void crz_chan_clock(int h, int gain_code, int phase_code, int8_t *adc);
double crz_chan_analog(int h, double position);
double crz_chan_noise(int h);
double crz_chan_pw50(int h);
/* Instants of the LANES samples of the last crz_chan_clock call (NaN in unused lanes) */
void crz_chan_instants(int h, double *instant);
double crz_chan_next_instant(int h);

/* Floating-point read channel (chan_float.c) */

/* NRZ data source for the floating-point channel; the default is independent random bits */
typedef void (*crz_float_source)(void *context, uint8_t *x, int count);

typedef struct {
  crz_chan_param channel; /* medium and noise; the AFE is ideal */
  int target[3];          /* integer target g0, g1, g2; all zero picks the best */
  int eq_taps;            /* least-squares FIR length */
  int noise_predictive;   /* 1: data-dependent 2-tap noise prediction, 0: plain Viterbi */
  long train_bits;        /* bits used to train the equalizer and predictors */
  long bits;              /* bits counted for the error rate */
  uint64_t seed;

  /* adaptive mode: LMS from detuned taps with gain and timing loops, all in floating point */
  int adaptive;
  double detune;          /* fraction taken off every tap but the main one at the start */
  double lms_step;        /* LMS step, per unit input power */
  double gain_step;       /* AGC step */
  double timing_kp;       /* timing loop proportional gain, T per unit detector output */
  double timing_ki;       /* timing loop integral gain */
  long adapt_bits;        /* bits of adaptation before the predictors are trained */
  crz_float_source source;
  void *source_context;
} crz_float_cfg;

typedef struct {
  long bits;
  long errors_c;     /* code-bit errors, c(k) = x(k) xor x(k-1) */
  long errors_x;     /* NRZ bit errors */
  double ber;        /* errors_c / bits */
  int target[3];
  int eq_delay;
  double eq[32];
  double eq_amp[40]; /* mean of r(k + eq_delay - i) L(k) over the training bits, i = -8..31 at i + 8 */
  double mse;        /* equalized error power, target units */
  double snr_eq_db;  /* target energy over equalized error */
  double start_mse;  /* adaptive mode: error power over the first 2,000 bits */
  double gain;       /* adaptive mode: AGC gain at the end */
  double phase;      /* adaptive mode: sampling phase at the end, in T */
  double phase_min;  /* adaptive mode: phase range over the detected bits */
  double phase_max;
} crz_float_result;

void crz_float_default(crz_float_cfg *cfg);
int crz_float_run(const crz_float_cfg *cfg, crz_float_result *result);

/* Detector code-bit error rate at an SNR and user density, with the best target */
double crz_float_ber(double snr_db, double user_density, int bits, int seed);

/* SNR (1 dB steps, log-linear interpolation) at which the code-bit error rate falls to target */
double crz_float_snr_for_ber(double target_ber, double user_density, int bits, int seed);

/* Floating-point model checks; prints progress and returns the failure count */
int crz_float_check(int seed);

/* Write path (wr_model.c) */

uint32_t crz_wr_crc32(const uint8_t *bytes, int count);
uint32_t crz_wr_sector_crc(const uint32_t words[CRZ_SECTOR_WORDS]);
void crz_wr_user_bits(const uint32_t words[CRZ_SECTOR_WORDS], uint8_t u[CRZ_USER_BITS]);
/*
 * Modulation code. crz_wr_mod_encode maps a user word (u[16m] as bit 15) to its codeword (bit 16
 * recorded first); crz_wr_mod_decode returns 0 for a word outside the codeword set.
 */
int crz_wr_mod_valid(uint32_t word);
int crz_wr_mod_valid_count(void);
uint32_t crz_wr_mod_encode(uint32_t user_word);
uint32_t crz_wr_mod_decode(uint32_t code);
void crz_wr_modulate(const uint8_t u[CRZ_USER_BITS], uint8_t v[CRZ_CODED_BITS]);

void crz_wr_ldpc_encode(const uint8_t v[CRZ_CODED_BITS], uint8_t p[CRZ_LDPC_PARITY]);
int crz_wr_ldpc_syndrome_weight(const uint8_t codeword[CRZ_LDPC_N]);
void crz_wr_data_field(const uint8_t v[CRZ_CODED_BITS], const uint8_t p[CRZ_LDPC_PARITY],
                       uint8_t data[CRZ_DATA_BITS]);
void crz_wr_sector_bits(const uint8_t data[CRZ_DATA_BITS], uint8_t c[CRZ_SECTOR_BITS]);

/*
 * NRZ and precompensation codes of a sector's code bits. The table is indexed by c(k-1),
 * c(k-2), c(k-3) with c(k-1) as bit 0, and bits before the sector count as 0.
 */
void crz_wr_precode(const uint8_t c[CRZ_SECTOR_BITS], const uint8_t table[8], int enable,
                    uint8_t nrz[CRZ_SECTOR_BITS], uint8_t precomp[CRZ_SECTOR_BITS]);

/* Write port bits and codes of one sector, from its 1,024 AXI words */
void crz_model_write_sector(const uint32_t words[CRZ_SECTOR_WORDS], const uint8_t table[8],
                            int enable, uint8_t nrz[CRZ_SECTOR_BITS],
                            uint8_t precomp[CRZ_SECTOR_BITS]);

/*
 * DPI forms of the two calls above on open arrays (svOpenArrayHandle), bound in SV to the names
 * crz_model_write_sector and crz_wr_stream_runs. They live in wr_model.c and need svdpi.h.
 */

/* Longest runs of the data field of a written sector, on c(k) = x(k) xor x(k-1) */
void crz_wr_stream_runs(const uint8_t nrz[CRZ_SECTOR_BITS], int *k, int *mtr, int *i_run);

/*
 * Write statuses held for the status port: a queue of CRZ_WR_STATUS_QUEUE plus the port's output
 * register. The model follows events in the order of one clock, a port take before a decision,
 * and holds only for a port that carries no read status.
 */
#define CRZ_WR_STATUS_QUEUE 4
#define CRZ_WR_STATUS_HELD (CRZ_WR_STATUS_QUEUE + 1)

typedef struct {
  int held;
  uint32_t lost;
} crz_wr_status_queue;

/* Hard reset: empty, nothing counted */
void crz_wr_status_reset(crz_wr_status_queue *queue);
/* A write status is decided; returns 1 when it is kept and 0 when it is dropped and counted */
int crz_wr_status_decide(crz_wr_status_queue *queue);
/* The port takes a write status; returns 0 when none was held */
int crz_wr_status_take(crz_wr_status_queue *queue);
/* Soft reset: the statuses behind the port register turn ABORTED; returns how many */
int crz_wr_status_soft_reset(const crz_wr_status_queue *queue);

/*
 * DPI form on one queue per simulation, bound in SV to crz_model_wr_status: event 0 resets,
 * 1 decides (returns 1 kept, 0 dropped), 2 takes (returns 1 taken), 3 returns the lost count,
 * 4 is a soft reset (returns the statuses turned ABORTED).
 */
int crz_dpi_wr_status(int event);

/* Write model checks (wr_check.c) */
int crz_wr_check(int seed);

/* Channel checks (chan_check.c); each prints its progress and returns the failure count */
int crz_chan_check_snr(int seed);
int crz_chan_check_afe(int seed);
int crz_chan_check_medium(int seed);

/*
 * Closed read of a written sector (read_closed.c), in which the live model drives the AFE's codes
 * and reads its adc. The caller sets lanes, the clock at which the gate opens (start), the gate
 * clocks with adc valid and an instant array of capacity samples. The instant of each adc sample
 * from the gate on is kept there, and samples counts them.
 */
typedef struct {
  int lanes;
  long start;
  long valid_clocks;
  double *instant;
  long capacity;
  long samples;
  crz_chan *chan;
  crz_live *live;
  int8_t pipe[2][CRZ_MAX_LANES];
} crz_closed_read;

/* Write the sector at position and start the read with its first preamble sample at tau0 */
int crz_closed_open(crz_closed_read *read, const crz_chan_param *param, int track_bits,
                    uint64_t seed, int position, const uint8_t *nrz, int lead, double tau0);
void crz_closed_clock(crz_closed_read *read, const crz_live_cfg *cfg, long clock,
                      crz_live_output *out);
void crz_closed_close(crz_closed_read *read);

#ifdef __cplusplus
}
#endif

#endif
