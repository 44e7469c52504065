/* Detector accuracy of the fixed-point and floating-point chains */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../model/crz_model.h"

/* Entry points called over DPI, where this file is compiled as C++ */
#ifdef __cplusplus
extern "C" {
#endif
int crz_accuracy_check(int seed, int hold_loops);
int crz_acc_long_run(int seed, int lanes, int sectors);
void crz_acc_stream_clear(void);
void crz_acc_stream_push(int lanes, const int8_t y[CRZ_MAX_LANES], const uint8_t x[CRZ_MAX_LANES],
                         const uint8_t erase[CRZ_MAX_LANES]);
double crz_acc_stream_mse(const int target[CRZ_TARGET_TAPS], int first, int last);
int crz_acc_stream_errors(int chan, int origin, int sector_position, int first,
                          const uint32_t words[CRZ_ZONE_WORDS]);
int crz_acc_stream_train(int chan, int origin, int sector_position, const uint32_t words[CRZ_ZONE_WORDS]);
void crz_acc_stream_predictors(uint32_t words[CRZ_ZONE_WORDS]);
#ifdef __cplusplus
}
#endif

#define ACC_POSITION 1024
#define ACC_TRACK_SECTORS 24
#define ACC_PITCH (((CRZ_SECTOR_BITS + 7) / 8) * 8 + 512)
#define ACC_TRACK_BITS (ACC_POSITION + ACC_TRACK_SECTORS * ACC_PITCH + 1024)
#define ACC_GAP_CLOCKS 48
#define ACC_PIN_CLOCKS 2
#define ACC_MAX_CLOCKS (CRZ_SECTOR_BITS / 4 + 8)
#define ACC_WARMUP_SECTORS 2
#define ACC_TRAIN_SECTORS 2
#define ACC_MAX_BITS (CRZ_SECTOR_BITS + 128 * CRZ_MAX_LANES)
#define ACC_GAIN_OPEN(lanes) ((lanes) == 8 ? 60 : 120)
#define ACC_PROGRESS_BITS 4000000L
#define ACC_NP_WEIGHT 64.0

typedef struct {
  double user_density;
  int target[CRZ_TARGET_TAPS];
  int lanes;
  int adapt;
  int lms_shift;
  int hold_loops;
  int gain_pinned;
  int gain_offset;
  uint64_t seed;
} acc_setup;

typedef struct {
  double snr_db;
  long bits;
  long errors;
  int sectors;
  int frame_misses;
  double mse;
} acc_point;

/* Noise statistics per pattern, for the predictor training */
typedef struct {
  double a[CRZ_SD_PATTERNS][3];
  double b[CRZ_SD_PATTERNS][2];
  double e[CRZ_SD_PATTERNS];
  double n[CRZ_SD_PATTERNS];
} acc_noise;

typedef struct {
  int lanes;
  int adapt;
  int hold_loops;
  int gain_pinned;
  int gain_offset;
  crz_chan *chan;
  crz_live *live;
  crz_live_cfg cfg;
  crz_read_zone zone;
  crz_rng rng;
  uint8_t track[ACC_TRACK_SECTORS][CRZ_SECTOR_BITS];
  int next;
  long track_clock;
  int pin_gain[ACC_PIN_CLOCKS];
  int pin_phase[ACC_PIN_CLOCKS];
  uint8_t nrz[CRZ_SECTOR_BITS];
  double trace_phase[ACC_MAX_CLOCKS];
  double trace_gain[ACC_MAX_CLOCKS];
  double trace_energy[ACC_MAX_CLOCKS];
  uint8_t x[ACC_MAX_BITS];
  uint8_t erase[ACC_MAX_BITS];
  uint8_t restart[ACC_MAX_BITS];
  int8_t y[ACC_MAX_BITS];
  int count;
  acc_noise noise;
} acc_fixed;

/* Data field of written sectors, for the floating-point chain */
typedef struct {
  crz_rng rng;
  uint8_t nrz[CRZ_SECTOR_BITS];
  int used;
} acc_source;

static void random_sector(crz_rng *rng, uint8_t nrz[CRZ_SECTOR_BITS])
{
  static uint32_t words[CRZ_SECTOR_WORDS];
  static uint8_t precomp[CRZ_SECTOR_BITS];
  static const uint8_t table[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int w;

  for (w = 0; w < CRZ_SECTOR_WORDS; w++)
    words[w] = (uint32_t)(crz_rng_next(rng) >> 32);
  crz_model_write_sector(words, table, 0, nrz, precomp);
}

static void source_bits(void *context, uint8_t *x, int count)
{
  acc_source *source = (acc_source *)context;
  int k;

  for (k = 0; k < count; k++) {
    if (source->used == 0 || source->used >= CRZ_DATA_BITS) {
      random_sector(&source->rng, source->nrz);
      source->used = 0;
    }
    x[k] = source->nrz[CRZ_DATA_OFFSET + source->used];
    source->used++;
  }
}

/* Noiseless level of bit b of the sector on the detector scale */
static int level_at(const int8_t *g, const uint8_t *nrz, int b)
{
  int sum = 0;
  int j;

  for (j = 0; j < CRZ_TARGET_TAPS; j++) {
    int bit = b - j >= 0 ? nrz[b - j] : 0;
    sum += g[j] * (bit ? 1 : -1);
  }
  return 16 * sum;
}

/* Report a long point while it runs, on stderr so that the sweep log stays one line a point */
static void progress(const char *name, const acc_point *point, long *next)
{
  if (point->bits < *next)
    return;
  *next += ACC_PROGRESS_BITS;
  fprintf(stderr, "accuracy: %s at %.2f dB: %ld errors in %ld bits so far\n", name, point->snr_db, point->errors,
          point->bits);
}

/* Record a fresh track of sectors and start reading it, with the live path reset */
static void start_track(acc_fixed *fixed)
{
  crz_live_input in;
  crz_live_output out;
  int s;
  int n;

  crz_chan_erase_ptr(fixed->chan);
  for (s = 0; s < ACC_TRACK_SECTORS; s++) {
    random_sector(&fixed->rng, fixed->track[s]);
    crz_chan_write_ptr(fixed->chan, ACC_POSITION + s * ACC_PITCH, CRZ_SECTOR_BITS, fixed->track[s], NULL);
  }
  crz_chan_read_begin_ptr(fixed->chan, ACC_POSITION - 4 * fixed->lanes);

  /* the AFE model starts at phase 0 and nominal gain, and so does the live path */
  memset(&in, 0, sizeof(in));
  for (n = 0; n < 2; n++)
    crz_live_step(fixed->live, &fixed->cfg, &in, &out);
  for (n = 0; n < ACC_PIN_CLOCKS; n++) {
    fixed->pin_gain[n] = CRZ_CHAN_GAIN_NOMINAL;
    fixed->pin_phase[n] = 0;
  }
  fixed->track_clock = 0;
}

/*
 * Read the next sector of the track through the AFE model and the live path, keeping its
 * decision stream. The gate opens 4 clocks ahead of the sector, and the codes reach the AFE
 * model two clocks after the live path drives them, as they do through the pins of the top.
 */
static void read_sector(acc_fixed *fixed)
{
  long gate;
  long end;
  crz_live_input in;
  crz_live_output out;
  int8_t adc[CRZ_MAX_LANES];
  int i;

  if (fixed->next == 0)
    start_track(fixed);
  memcpy(fixed->nrz, fixed->track[fixed->next], CRZ_SECTOR_BITS);
  gate = (long)fixed->next * ACC_PITCH / fixed->lanes;
  end = gate + (CRZ_SECTOR_BITS + fixed->lanes - 1) / fixed->lanes + 4;
  fixed->next = (fixed->next + 1) % ACC_TRACK_SECTORS;

  fixed->count = 0;
  for (; fixed->track_clock < end + ACC_GAP_CLOCKS; fixed->track_clock++) {
    long clock = fixed->track_clock;

    /* drive the AFE with the pinned gain code when one is given */
    crz_chan_clock_ptr(fixed->chan,
                       fixed->gain_pinned ? fixed->zone.live.gain_default + fixed->gain_offset
                                       : fixed->pin_gain[ACC_PIN_CLOCKS - 1],
                       fixed->pin_phase[ACC_PIN_CLOCKS - 1], NULL, adc);
    for (i = ACC_PIN_CLOCKS - 1; i > 0; i--) {
      fixed->pin_gain[i] = fixed->pin_gain[i - 1];
      fixed->pin_phase[i] = fixed->pin_phase[i - 1];
    }
    memset(&in, 0, sizeof(in));
    in.rst_n = 1;
    in.valid = (uint8_t)(clock >= gate && clock < end);
    in.tag.start = (uint8_t)(clock == gate);

    /*
     * A held gain loop still takes the acquisition's gain load, which lands at most 49 clocks
     * (8 lanes) or 113 clocks (4 lanes) after the start, so the freeze is set only 60 or 120
     * clocks after it, before the first decision-directed update can arrive. It is cleared again
     * when the gate falls, so that the gap returns the code to gain_default and the next sector
     * starts there rather than at the code the last one was held at.
     */
    fixed->cfg.gain_freeze =
        (uint8_t)(fixed->hold_loops && clock >= gate + ACC_GAIN_OPEN(fixed->lanes) && clock < end);
    for (i = 0; i < fixed->lanes; i++)
      in.adc[i] = adc[i];
    crz_live_step(fixed->live, &fixed->cfg, &in, &out);

    /* loop codes and tap energy of the gate, the phase unwrapped the shorter way */
    if (in.valid) {
      long index = clock - gate;
      double energy = 0.0;
      double step = (double)((out.phase_code - fixed->pin_phase[0] + 64 + 128) % 128 - 64);
      for (i = 0; i < CRZ_EQ_TAPS; i++)
        energy += (double)out.taps[i] * out.taps[i];
      fixed->trace_phase[index] = index == 0 ? out.phase_code : fixed->trace_phase[index - 1] + step;
      fixed->trace_gain[index] = out.gain_code;
      fixed->trace_energy[index] = energy;
    }
    fixed->pin_gain[0] = out.gain_code;
    fixed->pin_phase[0] = out.phase_code;
    if (!out.dec.valid)
      continue;
    for (i = 0; i < fixed->lanes && fixed->count < ACC_MAX_BITS; i++) {
      fixed->x[fixed->count] = out.dec.x[i];
      fixed->erase[fixed->count] = out.dec.erase[i];
      fixed->restart[fixed->count] = (uint8_t)(i == 0 && out.dec.restart);
      fixed->y[fixed->count] = (int8_t)out.dec.data[i];
      fixed->count++;
    }
  }
}

/* Gather the noise statistics of a data field, with y[b] the sample of sector bit b */
static void gather_noise(acc_noise *noise, const int8_t *g, const int8_t *y, const uint8_t *nrz)
{
  int d;

  for (d = 2; d < CRZ_DATA_BITS; d++) {
    int b = CRZ_DATA_OFFSET + d;
    double e0 = y[b] - level_at(g, nrz, b);
    double e1 = y[b - 1] - level_at(g, nrz, b - 1);
    double e2 = y[b - 2] - level_at(g, nrz, b - 2);
    int p = 4 * nrz[b] + 2 * nrz[b - 1] + nrz[b - 2];

    noise->a[p][0] += e1 * e1;
    noise->a[p][1] += e1 * e2;
    noise->a[p][2] += e2 * e2;
    noise->b[p][0] += e0 * e1;
    noise->b[p][1] += e0 * e2;
    noise->e[p] += e0 * e0;
    noise->n[p] += 1.0;
  }
}

/*
 * Quantize the predictors and pattern weights. The smallest variance gets weight 64, which
 * keeps the branch metric below its clamp, and the bias carries the log variance on the same
 * scale.
 */
static void set_predictors(const acc_noise *noise, crz_sd_param *sd)
{
  double variance[CRZ_SD_PATTERNS];
  double smallest = 1e300;
  double scale;
  int p;

  for (p = 0; p < CRZ_SD_PATTERNS; p++) {
    double a0 = noise->a[p][0];
    double a1 = noise->a[p][1];
    double a2 = noise->a[p][2];
    double det = a0 * a2 - a1 * a1;
    double q0 = 0.0;
    double q1 = 0.0;
    double n = noise->n[p];
    int t0;
    int t1;

    if (n > 16.0 && det > 0.0) {
      q0 = (noise->b[p][0] * a2 - noise->b[p][1] * a1) / det;
      q1 = (noise->b[p][1] * a0 - noise->b[p][0] * a1) / det;
    }
    t0 = crz_model_clamp((int)lround(128.0 * q0), -128, 127);
    t1 = crz_model_clamp((int)lround(128.0 * q1), -128, 127);
    sd->np[p].taps[0] = (int8_t)t0;
    sd->np[p].taps[1] = (int8_t)t1;
    q0 = t0 / 128.0;
    q1 = t1 / 128.0;

    /* residual power with the quantized taps */
    variance[p] = n > 0.0 ? (noise->e[p] - 2.0 * q0 * noise->b[p][0] - 2.0 * q1 * noise->b[p][1] + q0 * q0 * a0 +
                             2.0 * q0 * q1 * a1 + q1 * q1 * a2) / n
                          : 0.0;
    if (variance[p] < 1.0)
      variance[p] = 1.0;
    if (variance[p] < smallest)
      smallest = variance[p];
  }

  scale = ACC_NP_WEIGHT * smallest / 1024.0;
  for (p = 0; p < CRZ_SD_PATTERNS; p++) {
    sd->np[p].weight = (uint8_t)crz_model_clamp((int)lround(scale * 1024.0 / variance[p]), 1, 255);
    sd->np[p].bias = (uint8_t)crz_model_clamp((int)lround(scale * log(variance[p] / smallest)), 0, 255);
  }
}

/* Detect the data field of the last sector and count code-bit errors */
static void count_errors(acc_fixed *fixed, acc_point *point)
{
  static uint8_t decision[CRZ_DATA_BITS];
  static int8_t llr[CRZ_DATA_BITS];
  static int8_t frame_y[CRZ_FRAME_BITS];
  static uint8_t frame_erase[CRZ_FRAME_BITS];
  crz_fmt_result format;
  int expected = 4 * fixed->lanes + CRZ_FRAME_OFFSET;
  int window;
  int d;

  /* frame by the format model and check it against the written position */
  crz_model_format_sector(fixed->x, fixed->erase, fixed->restart, fixed->count, &fixed->zone.fmt, 0,
                          &format);
  if (format.frame_start != expected)
    point->frame_misses++;
  memcpy(frame_y, fixed->y + expected, CRZ_FRAME_BITS);
  memcpy(frame_erase, fixed->erase + expected, CRZ_FRAME_BITS);

  for (window = 0; window < CRZ_SD_WINDOWS; window++) {
    int start = CRZ_SD_PAYLOAD * window;
    crz_model_sova_window(window, frame_y + start, frame_erase + start, 0, &fixed->zone.sd, llr + start,
                          decision + start);
  }
  for (d = 0; d < CRZ_DATA_BITS; d++) {
    int b = CRZ_DATA_OFFSET + d;
    int c = fixed->nrz[b] ^ fixed->nrz[b - 1];
    point->errors += decision[d] != c;
  }
  point->bits += CRZ_DATA_BITS;
  point->sectors++;

  /* equalized error power of the data field, in target units */
  for (d = 0; d < CRZ_DATA_BITS; d++) {
    int b = CRZ_DATA_OFFSET + d;
    double e = (fixed->y[4 * fixed->lanes + b] - level_at(fixed->zone.live.target, fixed->nrz, b)) / 16.0;
    point->mse += e * e / CRZ_DATA_BITS;
  }
}

/* Fixed-point chain at one SNR: zone design, predictor training, then counted sectors */
static void fixed_point(const acc_setup *setup, double snr_db, long min_errors, long max_bits, acc_point *point)
{
  acc_fixed *fixed = (acc_fixed *)calloc(1, sizeof(acc_fixed));
  crz_chan_param param;
  uint32_t words[CRZ_ZONE_WORDS];
  long report = ACC_PROGRESS_BITS;
  int s;

  memset(point, 0, sizeof(*point));
  point->snr_db = snr_db;
  fixed->lanes = setup->lanes;
  fixed->adapt = setup->adapt;
  fixed->hold_loops = setup->hold_loops;
  fixed->gain_pinned = setup->gain_pinned;
  fixed->gain_offset = setup->gain_offset;
  crz_rng_seed(&fixed->rng, setup->seed * 7919u + (uint64_t)lround(snr_db * 100.0));

  /* factory zone designed at this SNR */
  if (crz_model_design_zone_loaded(setup->user_density, snr_db, setup->target, (int)setup->seed, words) < 0) {
    printf("accuracy: FAILED, the zone design at %.2f dB does not put the main cursor on t4\n", snr_db);
    exit(1);
  }
  crz_model_zone_unpack(words, 0, &fixed->zone);
  fixed->cfg.bank[0] = fixed->zone.live;
  fixed->cfg.bank[1] = fixed->zone.live;
  fixed->cfg.eq_adapt = (uint8_t)setup->adapt;
  fixed->cfg.gain_freeze = (uint8_t)setup->hold_loops;
  fixed->cfg.timing_freeze = (uint8_t)setup->hold_loops;
  fixed->cfg.bank[0].lms_shift = (uint8_t)setup->lms_shift;
  fixed->cfg.bank[1].lms_shift = (uint8_t)setup->lms_shift;

  crz_chan_default(&param);
  param.user_density = setup->user_density;
  param.snr_db = snr_db;
  fixed->chan = crz_chan_new(&param, ACC_TRACK_BITS, fixed->lanes, setup->seed + 17u);
  fixed->live = crz_live_new(fixed->lanes);

  /* settle the taps, then train the predictors on known sectors */
  for (s = 0; s < ACC_WARMUP_SECTORS; s++)
    read_sector(fixed);
  for (s = 0; s < ACC_TRAIN_SECTORS; s++) {
    read_sector(fixed);
    gather_noise(&fixed->noise, fixed->zone.live.target, fixed->y + 4 * fixed->lanes, fixed->nrz);
  }
  set_predictors(&fixed->noise, &fixed->zone.sd);

  while (point->errors < min_errors && point->bits < max_bits) {
    read_sector(fixed);
    count_errors(fixed, point);
    progress("fixed point", point, &report);
  }
  point->mse /= point->sectors > 0 ? point->sectors : 1;

  crz_live_free(fixed->live);
  crz_chan_free(fixed->chan);
  free(fixed);
}

/* Floating-point chain at one SNR on the same kind of data */
static void float_point(const acc_setup *setup, double snr_db, long min_errors, long max_bits, acc_point *point)
{
  crz_float_cfg cfg;
  crz_float_result result;
  acc_source source;
  long batch = 1000000;
  long report = ACC_PROGRESS_BITS;

  memset(point, 0, sizeof(*point));
  memset(&source, 0, sizeof(source));
  point->snr_db = snr_db;
  crz_rng_seed(&source.rng, setup->seed * 104729u + (uint64_t)lround(snr_db * 100.0));

  crz_float_default(&cfg);
  cfg.channel.user_density = setup->user_density;
  cfg.channel.snr_db = snr_db;
  memcpy(cfg.target, setup->target, sizeof(cfg.target));
  cfg.adaptive = 1;
  cfg.source = source_bits;
  cfg.source_context = &source;

  while (point->errors < min_errors && point->bits < max_bits) {
    cfg.bits = max_bits - point->bits < batch ? max_bits - point->bits : batch;
    cfg.seed = setup->seed + 31u * (uint64_t)point->sectors;
    crz_float_run(&cfg, &result);
    point->bits += result.bits;
    point->errors += result.errors_c;
    point->mse += result.mse;
    point->sectors++;
    progress("floating point", point, &report);
  }
  point->mse /= point->sectors > 0 ? point->sectors : 1;
}

/*
 * Target picked by the floating-point model at the reference SNR. The float search does not
 * see scale, so the pick is multiplied up as far as the 4-bit taps and the detector levels
 * (16 times the sum of |g| within 127) allow, which gives the fixed chain its full resolution.
 */
static void pick_target(double user_density, uint64_t seed, int target[CRZ_TARGET_TAPS])
{
  crz_float_cfg cfg;
  crz_float_result result;
  int factor;
  int j;

  crz_float_default(&cfg);
  cfg.channel.user_density = user_density;
  cfg.channel.snr_db = 23.0;
  cfg.bits = 1000;
  cfg.seed = seed;
  crz_float_run(&cfg, &result);
  for (factor = 1;; factor++) {
    int next = factor + 1;
    int sum = 0;
    int fits = 1;
    for (j = 0; j < CRZ_TARGET_TAPS; j++) {
      sum += abs(next * result.target[j]);
      if (next * result.target[j] > 7 || next * result.target[j] < -8)
        fits = 0;
    }
    if (!fits || 16 * sum > 127)
      break;
  }
  for (j = 0; j < CRZ_TARGET_TAPS; j++)
    target[j] = factor * result.target[j];
}

/* Short check for make test: fixed point at S against floating point at S - 0.5 dB */
int crz_accuracy_check(int seed, int hold_loops)
{
  acc_setup setup;
  acc_point fixed;
  acc_point floating;
  acc_point floating_low;
  int failures = 0;

  memset(&setup, 0, sizeof(setup));
  setup.user_density = CRZ_CHAN_DU_REF;
  setup.lanes = 8;
  setup.adapt = 1;
  setup.lms_shift = 8;
  setup.hold_loops = hold_loops;
  setup.seed = (uint64_t)(uint32_t)seed;
  pick_target(setup.user_density, setup.seed, setup.target);
  printf("accuracy: Du %.2f, target [%d %d %d], gain and timing loops %s, seed %d\n", setup.user_density,
         setup.target[0], setup.target[1], setup.target[2], hold_loops ? "held" : "closed", seed);

  fixed_point(&setup, 20.0, 1000000, 4L * CRZ_DATA_BITS, &fixed);
  printf("accuracy: fixed point    20.0 dB: BER %.3e (%ld errors in %ld bits), MSE %.4f\n",
         (double)fixed.errors / fixed.bits, fixed.errors, fixed.bits, fixed.mse);
  float_point(&setup, 20.0, 1000000, 300000, &floating);
  printf("accuracy: floating point 20.0 dB: BER %.3e (%ld errors in %ld bits), MSE %.4f\n",
         (double)floating.errors / floating.bits, floating.errors, floating.bits, floating.mse);
  float_point(&setup, 19.5, 1000000, 300000, &floating_low);
  printf("accuracy: floating point 19.5 dB: BER %.3e (%ld errors in %ld bits), MSE %.4f\n",
         (double)floating_low.errors / floating_low.bits, floating_low.errors, floating_low.bits,
         floating_low.mse);

  /* the fixed chain must not lose more than 0.5 dB at this error rate either */
  if (fixed.frame_misses != 0)
    printf("accuracy: %d sectors framed away from their written position, counted there\n",
           fixed.frame_misses);
  if (fixed.errors == 0 || floating.errors == 0) {
    printf("accuracy: no errors counted, so the comparison cannot be made\n");
    failures++;
  }
  if ((double)fixed.errors / fixed.bits > (double)floating_low.errors / floating_low.bits) {
    printf("accuracy: fixed point at 20.0 dB is worse than floating point at 19.5 dB\n");
    failures++;
  }
  printf("accuracy: %d failures\n", failures);
  return failures;
}

/*
 * Long run with the gain loop, the timing loop and the LMS closed: every 512-bit average of the
 * phase code, the gain code and the tap energy from bit 8,192 to the end of each sector must stay
 * within 6 codes, 3 codes and 0.5 dB of the average at bit 8,192.
 */
int crz_acc_long_run(int seed, int lanes, int sectors)
{
  acc_fixed *fixed = (acc_fixed *)calloc(1, sizeof(acc_fixed));
  crz_chan_param param;
  uint32_t words[CRZ_ZONE_WORDS];
  int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  double worst[3] = {0.0, 0.0, 0.0};
  int failures = 0;
  int s;

  fixed->lanes = lanes;
  crz_rng_seed(&fixed->rng, (uint64_t)(uint32_t)seed * 7919u + 23u);
  if (crz_model_design_zone_loaded(CRZ_CHAN_DU_REF, 23.0, target, seed, words) < 0) {
    printf("long run: the zone design does not put the main cursor on t4\n");
    failures++;
  }
  crz_model_zone_unpack(words, 0, &fixed->zone);
  fixed->cfg.bank[0] = fixed->zone.live;
  fixed->cfg.bank[0].lms_shift = 3;
  fixed->cfg.bank[1] = fixed->cfg.bank[0];
  fixed->cfg.eq_adapt = 1;
  crz_chan_default(&param);
  param.snr_db = 23.0;
  fixed->chan = crz_chan_new(&param, ACC_TRACK_BITS, lanes, (uint64_t)(uint32_t)seed + 17u);
  fixed->live = crz_live_new(lanes);
  printf("long run: %d lanes, %d sectors at 23 dB, 0 ppm, lms_shift 3, loops closed\n", lanes, sectors);

  for (s = 0; s < sectors; s++) {
    int first = 8192 / lanes;
    int span = 512 / lanes;
    int clocks = CRZ_SECTOR_BITS / lanes;
    double reference[3] = {0.0, 0.0, 0.0};
    double deviation[3] = {0.0, 0.0, 0.0};
    int start;
    int k;

    read_sector(fixed);
    for (start = first; start + span <= clocks; start += span) {
      double mean[3] = {0.0, 0.0, 0.0};
      double change[3];
      for (k = start; k < start + span; k++) {
        mean[0] += fixed->trace_phase[k] / span;
        mean[1] += fixed->trace_gain[k] / span;
        mean[2] += fixed->trace_energy[k] / span;
      }
      if (start == first)
        memcpy(reference, mean, sizeof(mean));
      change[0] = fabs(mean[0] - reference[0]);
      change[1] = fabs(mean[1] - reference[1]);
      change[2] = fabs(10.0 * log10(mean[2] / reference[2]));
      for (k = 0; k < 3; k++)
        if (change[k] > deviation[k])
          deviation[k] = change[k];
    }
    printf("long run: sector %d: largest drift %.2f phase codes, %.2f gain codes, %.3f dB tap energy\n", s,
           deviation[0], deviation[1], deviation[2]);
    if (deviation[0] > 6.0 || deviation[1] > 3.0 || deviation[2] > 0.5)
      failures++;
    for (k = 0; k < 3; k++)
      if (deviation[k] > worst[k])
        worst[k] = deviation[k];
  }
  printf("long run: worst drift %.2f phase codes (limit 6), %.2f gain codes (limit 3), %.3f dB tap energy "
         "(limit 0.5), %d sectors over a limit\n",
         worst[0], worst[1], worst[2], failures);

  crz_live_free(fixed->live);
  crz_chan_free(fixed->chan);
  free(fixed);
  return failures;
}

/* Decision stream of one read gate, kept for the testbench measurements */

static struct {
  int count;
  int8_t y[ACC_MAX_BITS];
  uint8_t x[ACC_MAX_BITS];
  uint8_t erase[ACC_MAX_BITS];
  acc_noise noise;
} stream;

void crz_acc_stream_clear(void)
{
  stream.count = 0;
}

void crz_acc_stream_push(int lanes, const int8_t y[CRZ_MAX_LANES], const uint8_t x[CRZ_MAX_LANES],
                         const uint8_t erase[CRZ_MAX_LANES])
{
  int i;

  for (i = 0; i < lanes && stream.count < ACC_MAX_BITS; i++) {
    stream.y[stream.count] = y[i];
    stream.x[stream.count] = (uint8_t)(x[i] & 1u);
    stream.erase[stream.count] = (uint8_t)(erase[i] & 1u);
    stream.count++;
  }
}

/*
 * Mean of e squared over stream bits first..last, with e taken against the stream's own
 * decisions as the LMS forms it. Returns -1 when the stream is too short.
 */
double crz_acc_stream_mse(const int target[CRZ_TARGET_TAPS], int first, int last)
{
  double sum = 0.0;
  int b;

  if (first < 2 || last >= stream.count || last < first)
    return -1.0;
  for (b = first; b <= last; b++) {
    int level = 16 * (target[0] * (2 * stream.x[b] - 1) + target[1] * (2 * stream.x[b - 1] - 1) +
                      target[2] * (2 * stream.x[b - 2] - 1));
    double e = stream.y[b] - level;
    sum += e * e;
  }
  return sum / (double)(last - first + 1);
}

/*
 * Soft-detector code-bit errors over the data field of the stream from sector bit first on,
 * where stream bit b lies at track position origin + b, against the bits that the channel holds
 * there. The zone image gives the target and the predictor tables. Returns -1 when the stream
 * does not cover the frame.
 */
int crz_acc_stream_errors(int chan, int origin, int sector_position, int first,
                          const uint32_t words[CRZ_ZONE_WORDS])
{
  static uint8_t decision[CRZ_DATA_BITS];
  static int8_t llr[CRZ_DATA_BITS];
  crz_read_zone zone;
  int frame = sector_position + CRZ_FRAME_OFFSET - origin;
  int errors = 0;
  int window;
  int d;

  if (frame < 0 || frame + CRZ_FRAME_BITS > stream.count)
    return -1;
  crz_model_zone_unpack(words, 0, &zone);
  for (window = 0; window < CRZ_SD_WINDOWS; window++) {
    int start = CRZ_SD_PAYLOAD * window;
    crz_model_sova_window(window, stream.y + frame + start, stream.erase + frame + start, 0, &zone.sd,
                          llr + start, decision + start);
  }
  for (d = first > CRZ_DATA_OFFSET ? first - CRZ_DATA_OFFSET : 0; d < CRZ_DATA_BITS; d++) {
    int position = sector_position + CRZ_DATA_OFFSET + d;
    int c = crz_chan_bit(chan, position) ^ crz_chan_bit(chan, position - 1);
    errors += decision[d] != c;
  }
  return errors;
}

/*
 * Add the noise of the stream's data field to the predictor training, against the bits that the
 * channel holds. Returns -1 when the stream does not cover the sector.
 */
int crz_acc_stream_train(int chan, int origin, int sector_position, const uint32_t words[CRZ_ZONE_WORDS])
{
  static uint8_t nrz[CRZ_SECTOR_BITS];
  crz_read_zone zone;
  int start = sector_position - origin;
  int b;

  if (start < 0 || start + CRZ_SECTOR_BITS > stream.count)
    return -1;
  crz_model_zone_unpack(words, 0, &zone);
  for (b = 0; b < CRZ_SECTOR_BITS; b++)
    nrz[b] = (uint8_t)crz_chan_bit(chan, sector_position + b);
  gather_noise(&stream.noise, zone.live.target, stream.y + start, nrz);
  return 0;
}

/* Write the predictors trained so far into words 17 to 24 of a zone image and restart the training */
void crz_acc_stream_predictors(uint32_t words[CRZ_ZONE_WORDS])
{
  crz_sd_param sd;
  int p;

  set_predictors(&stream.noise, &sd);
  for (p = 0; p < CRZ_SD_PATTERNS; p++)
    words[17 + p] = (uint32_t)(uint8_t)sd.np[p].taps[0] | (uint32_t)(uint8_t)sd.np[p].taps[1] << 8 |
                    (uint32_t)sd.np[p].weight << 16 | (uint32_t)sd.np[p].bias << 24;
  memset(&stream.noise, 0, sizeof(stream.noise));
}

#ifdef CRZ_ACCURACY_MAIN

/*
 * SNR at which the error rate crosses target_ber, by log-linear interpolation between the two
 * points around it. Returns 1 with *snr set, 0 when the sweep did not reach it, and -1 with
 * *snr as an upper bound when the first point below has no error.
 */
static int crossing(const acc_point *points, int count, double target_ber, double *snr)
{
  int i;

  for (i = 1; i < count; i++) {
    double upper = (double)points[i - 1].errors / (double)points[i - 1].bits;
    double lower = (double)points[i].errors / (double)points[i].bits;
    if (upper >= target_ber && lower < target_ber) {
      if (points[i].errors == 0) {
        *snr = points[i].snr_db;
        return -1;
      }
      *snr = points[i - 1].snr_db + (points[i].snr_db - points[i - 1].snr_db) *
                                        (log10(upper) - log10(target_ber)) / (log10(upper) - log10(lower));
      return 1;
    }
  }
  return 0;
}

static const char *crossing_text(int found, double snr)
{
  static char text[2][64];
  static int next;
  char *out = text[next++ & 1];

  if (found > 0)
    snprintf(out, sizeof(text[0]), "crosses 1e-5 at %.2f dB", snr);
  else if (found < 0)
    snprintf(out, sizeof(text[0]), "crosses 1e-5 at or below %.2f dB (no error at that point)", snr);
  else
    snprintf(out, sizeof(text[0]), "does not cross 1e-5 within the sweep");
  return out;
}

typedef void (*acc_runner)(const acc_setup *, double, long, long, acc_point *);

static int sweep(const char *name, acc_runner runner, const acc_setup *setup, double first, double step,
                 int max_points, long min_errors, long max_bits, double target_ber, double *snr)
{
  acc_point points[64];
  int count = 0;
  int found = 0;

  while (count < max_points && count < 64) {
    acc_point *point = &points[count];
    runner(setup, first + step * count, min_errors, max_bits, point);
    printf("accuracy: %-14s SNR %5.2f dB: BER %.3e (%ld errors in %ld bits, %d frame misses), MSE %.4f\n",
           name, point->snr_db, (double)point->errors / (double)point->bits, point->errors, point->bits,
           point->frame_misses, point->mse);
    fflush(stdout);
    count++;
    found = crossing(points, count, target_ber, snr);
    if (found != 0)
      break;
  }
  return found;
}


static void usage(void)
{
  fprintf(stderr, "usage: crz_accuracy [--du D] [--start SNR] [--step DB] [--points N] [--errors N]\n"
                  "                    [--fixed-bits N] [--float-bits N] [--seed N] [--lms-shift N]\n"
                  "                    [--target G0 G1 G2] [--gain-offset D]\n"
                  "                    [--no-adapt] [--hold-loops] [--chain fixed|float|both]\n");
}

int main(int argc, char **argv)
{
  acc_setup setup;
  double start = 21.0;
  double step = 0.5;
  int points = 16;
  long min_errors = 100;
  long fixed_bits = 15000000;
  long float_bits = 20000000;
  double fixed_snr = 0.0;
  double float_snr = 0.0;
  const char *chain = "both";
  int fixed_found = 0;
  int float_found = 0;
  int i;

  memset(&setup, 0, sizeof(setup));
  setup.user_density = CRZ_CHAN_DU_REF;
  setup.lanes = 8;
  setup.adapt = 1;
  setup.lms_shift = 8;
  setup.seed = 1;
  for (i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--no-adapt"))
      setup.adapt = 0;
    else if (!strcmp(argv[i], "--hold-loops"))
      setup.hold_loops = 1;
    else if (i + 1 >= argc)
      return usage(), 2;
    else if (!strcmp(argv[i], "--du"))
      setup.user_density = atof(argv[++i]);
    else if (!strcmp(argv[i], "--start"))
      start = atof(argv[++i]);
    else if (!strcmp(argv[i], "--step"))
      step = atof(argv[++i]);
    else if (!strcmp(argv[i], "--points"))
      points = atoi(argv[++i]);
    else if (!strcmp(argv[i], "--errors"))
      min_errors = atol(argv[++i]);
    else if (!strcmp(argv[i], "--fixed-bits"))
      fixed_bits = atol(argv[++i]);
    else if (!strcmp(argv[i], "--float-bits"))
      float_bits = atol(argv[++i]);
    else if (!strcmp(argv[i], "--target") && i + 3 < argc) {
      int j;
      for (j = 0; j < CRZ_TARGET_TAPS; j++)
        setup.target[j] = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--lms-shift"))
      setup.lms_shift = atoi(argv[++i]);
    else if (!strcmp(argv[i], "--chain"))
      chain = argv[++i];
    else if (!strcmp(argv[i], "--seed"))
      setup.seed = (uint64_t)atol(argv[++i]);
    else if (!strcmp(argv[i], "--gain-offset")) {
      setup.gain_pinned = 1;
      setup.gain_offset = atoi(argv[++i]);
    }
    else
      return usage(), 2;
  }

  /* same target for both chains */
  if (setup.target[0] == 0 && setup.target[1] == 0 && setup.target[2] == 0)
    pick_target(setup.user_density, setup.seed, setup.target);
  printf("accuracy: Du %.2f, target [%d %d %d], LMS %s with lms_shift %d, gain and timing loops %s, "
         "detector BER target 1e-5\n",
         setup.user_density, setup.target[0], setup.target[1], setup.target[2], setup.adapt ? "on" : "off",
         setup.lms_shift, setup.hold_loops ? "held" : "closed");
  if (setup.gain_pinned)
    printf("accuracy: AFE gain code pinned at gain_default %+d\n", setup.gain_offset);

  if (strcmp(chain, "fixed") != 0) {
    float_found = sweep("floating point", float_point, &setup, start, step, points, min_errors, float_bits, 1e-5,
                        &float_snr);
    printf("accuracy: floating point %s\n", crossing_text(float_found, float_snr));
  }
  if (strcmp(chain, "float") != 0) {
    fixed_found = sweep("fixed point", fixed_point, &setup, start, step, points, min_errors, fixed_bits, 1e-5,
                        &fixed_snr);
    printf("accuracy: fixed point %s\n", crossing_text(fixed_found, fixed_snr));
  }
  if (strcmp(chain, "both") != 0)
    return float_found > 0 || fixed_found > 0 ? 0 : 1;

  if (float_found == 0 || fixed_found == 0) {
    printf("accuracy: FAILED, a chain did not cross 1e-5 within the sweep\n");
    return 1;
  }
  if (float_found < 0 || fixed_found < 0) {
    printf("accuracy: FAILED, a crossing is only bounded; run more bits per point\n");
    return 1;
  }
  printf("accuracy: crossings %.2f dB floating point, %.2f dB fixed point\n", float_snr, fixed_snr);
  printf("accuracy: fixed-point loss %.2f dB (target at most 0.5 dB): %s\n", fixed_snr - float_snr,
         fixed_snr - float_snr <= 0.5 ? "met" : "MISSED");
  if (fixed_snr - float_snr > 0.5) {
    printf("accuracy: FAILED, the loss is above 0.5 dB\n");
    return 1;
  }
  printf("accuracy: PASSED\n");
  return 0;
}

#endif
