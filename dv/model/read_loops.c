/* Gain and timing loop model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model_read.h"

#define PHASE_BITS 20
#define FREQ_LIMIT (1L << 15)
#define INTEGRATOR_LIMIT (1L << 23)
#define GAIN_LIMIT ((1L << 20) - 1)
#define TIMING_ERROR_LIMIT (1L << 17)
#define UPDATE_DELAY 5
#define ACQUIRE_CLOCKS 100
#define GEAR_UPDATES 384
#define GEAR_SECOND 192
#define RETRY_FROZEN 3
#define SYNC_BEHIND (-2)
#define FIT_LEAD 6
#define FIT_START 7
#define FIT_LANDING 12
#define GAIN_WINDOWS 32
#define GAIN_LEAD 10
/* the 8-lane load takes the coarse window's code from its own register, without the average */
#define COARSE_GAIN_LEAD 8
#define NO_WINDOW_LOAD 3
#define FIT_OUTLIER (3L << 17)
#define ADC_TOP 31
#define ADC_BOTTOM (-32)
#define RAIL_LEVEL 33
#define SEVEN_GROUPS_LEVEL 93
#define TURN_DELAY 3
#define TURN_UNIT (1L << 17)
#define REFIT_DELAY 13
#define TABLE_PI 3.14159265358979323846

static const int cordic_atan[8] = {1024, 605, 319, 162, 81, 41, 20, 10};

static const int level_exp[12] = {0,    482,  963,  1445, 1927, 2408,
                                  2890, 3372, 3853, 4335, 4816, 5298};

static const int level_mant[64] = {
    0,   11,  21,  32,  42,  52,  62,  72,  82,  91,  101, 110, 119, 128, 137, 146,
    155, 164, 172, 181, 189, 197, 205, 213, 221, 229, 237, 245, 252, 260, 267, 274,
    282, 289, 296, 303, 310, 317, 324, 331, 337, 344, 351, 357, 364, 370, 376, 383,
    389, 395, 401, 407, 413, 419, 425, 431, 437, 443, 448, 454, 460, 465, 471, 476};

/* 64 cos(2 pi k / 64), rounded */
static const int ripple_cos[64] = {
    64,  64,  63,  61,  59,  56,  53,  49,  45,  41,  36,  30,  24,  19,  12,  6,
    0,   -6,  -12, -19, -24, -30, -36, -41, -45, -49, -53, -56, -59, -61, -63, -64,
    -64, -64, -63, -61, -59, -56, -53, -49, -45, -41, -36, -30, -24, -19, -12, -6,
    0,   6,   12,  19,  24,  30,  36,  41,  45,  49,  53,  56,  59,  61,  63,  64};

#define FIT_TABLE_MAX 80

typedef struct {
  int groups;
  int clocks;
  int clock_shift;
  int last_coarse;
  int gain_span;
  int gain_lead;
  int fit_span;
  int fit_latest;
  int prior;
  int table_size;
  int turn_limit;
  int store_size;
  int store_last;
  int mark_merge;
  int mark_clear;
  int mark_span;
  long step;
  long freq_range;
  int64_t fit_a[FIT_TABLE_MAX + 1];
  int64_t fit_b[FIT_TABLE_MAX + 1];
  int64_t fit_c[FIT_TABLE_MAX + 1];
  int64_t fit_d[FIT_TABLE_MAX + 1];
} build_constants;

/* Tables of the fit reference and the gain average */
static int32_t table_scale[64];
static int32_t table_cos[1024];
static int32_t table_sin[1024];
static int32_t table_gain[256];
static int32_t table_reciprocal[GAIN_WINDOWS + 1];
static int32_t table_inverse[256];
static build_constants build_table[2];
static int tables_ready;

/* Arithmetic helpers */

static long shift_down(long value, int bits)
{
  return value >= 0 ? value >> bits : -((-value - 1) >> bits) - 1;
}

static int64_t shift_wide(int64_t value, int bits)
{
  if (bits < 0)
    return value * ((int64_t)1 << -bits);
  return value >= 0 ? value >> bits : -((-value - 1) >> bits) - 1;
}

static long clamp_long(long value, long low, long high)
{
  return value < low ? low : (value > high ? high : value);
}

static long wrap_bits(long value, int bits)
{
  unsigned long mask = (1UL << bits) - 1;
  unsigned long half = 1UL << (bits - 1);

  return (long)(((unsigned long)value + half) & mask) - (long)half;
}

/* Nearest integer to a real, halves away from zero */
static int32_t round_away(double value)
{
  return (int32_t)(value >= 0.0 ? floor(value + 0.5) : -floor(-value + 0.5));
}

/* Nearest integer to 2^24 x numerator / denominator (denominator > 0), halves away from zero */
static int64_t round_ratio(int64_t numerator, int64_t denominator)
{
  int64_t scaled = numerator * ((int64_t)1 << 24);
  int64_t magnitude = scaled < 0 ? -scaled : scaled;
  int64_t result = (2 * magnitude + denominator) / (2 * denominator);

  return scaled < 0 ? -result : result;
}

static int ring(long clock)
{
  return (int)(((clock % CRZ_LOOP_RING) + CRZ_LOOP_RING) % CRZ_LOOP_RING);
}

/* U of a clock with its 13 low bits cleared, the phase of the code that the AFE applies */
static int64_t applied_code(const crz_loops *loops, long clock)
{
  return shift_wide(loops->applied_seen[ring(clock)], 13) * 8192;
}

static long freq_of(const crz_loops *loops)
{
  return shift_down(loops->freq_integrator, 8);
}

/* Fit coefficients over the coarse window's clocks and the first n fit clocks */
static void fit_tables(build_constants *k)
{
  int n;

  for (n = 1; n <= k->table_size; n++) {
    int64_t count = k->clocks + n;
    int64_t sum = 0;
    int64_t square = 0;
    int64_t landing = n + FIT_LANDING;
    int64_t determinant;
    int t;

    for (t = -k->clocks + 1; t <= 0; t++) {
      sum += t;
      square += (int64_t)t * t;
    }
    for (t = FIT_START; t <= n + FIT_LEAD; t++) {
      sum += t;
      square += (int64_t)t * t;
    }
    determinant = count * (square + k->prior) - sum * sum;
    k->fit_a[n] = round_ratio(square + k->prior - landing * sum, determinant);
    k->fit_b[n] = round_ratio(count * landing - sum, determinant);
    k->fit_c[n] = round_ratio(-sum, determinant);
    k->fit_d[n] = round_ratio(count, determinant);
  }
}

static void build_tables(void)
{
  int b;
  int i;

  for (i = 0; i < 64; i++)
    table_scale[i] = round_away(4194304.0 / (TABLE_PI * (1.0 + i / 64.0)));
  for (i = 0; i < 1024; i++) {
    table_cos[i] = round_away(16384.0 * cos(2.0 * TABLE_PI * i / 1024.0));
    table_sin[i] = round_away(16384.0 * sin(2.0 * TABLE_PI * i / 1024.0));
  }
  for (i = -128; i < 128; i++)
    table_gain[i + 128] = round_away(16384.0 * pow(10.0, -i / 200.0));
  for (i = 1; i <= GAIN_WINDOWS; i++)
    table_reciprocal[i] = round_away(32768.0 / i);
  for (i = 0; i < 256; i++)
    table_inverse[i] = round_away(65536.0 / (256 + i));

  for (b = 0; b < 2; b++) {
    build_constants *k = &build_table[b];
    int lanes = b == 0 ? 8 : 4;

    k->groups = lanes / 4;
    k->clocks = 32 / lanes;
    k->clock_shift = lanes == 8 ? 2 : 3;
    k->last_coarse = lanes == 8 ? 39 : 87;
    k->gain_span = lanes == 8 ? 8 : 21;
    k->gain_lead = lanes == 8 ? COARSE_GAIN_LEAD : GAIN_LEAD;
    k->fit_span = lanes == 8 ? 40 : 80;
    k->fit_latest = lanes == 8 ? 47 : 95;
    k->prior = lanes == 8 ? 28 : 225;
    k->table_size = lanes == 8 ? 40 : 80;
    k->turn_limit = lanes == 8 ? 4 : 0;
    k->store_size = lanes == 8 ? 8 : 16;
    k->store_last = k->last_coarse - 2 * k->clocks - 1;
    k->mark_merge = lanes == 8 ? 0 : 2;
    k->mark_clear = lanes == 8 ? 2 : 4;
    k->mark_span = lanes == 8 ? 9 : 18;
    k->step = (2L * lanes) << 13;
    k->freq_range = 1536L * lanes;
    fit_tables(k);
  }
  tables_ready = 1;
}

static const build_constants *constants_for(int lanes)
{
  if (!tables_ready)
    build_tables();
  return &build_table[lanes == 8 ? 0 : 1];
}

void crz_loops_reset(crz_loops *loops)
{
  memset(loops, 0, sizeof(*loops));
  loops->gain = 128UL << 12;
  loops->held_code = 128;

  /* the histories keep running through a reset, so they hold the reset codes */
  memset(loops->gain_seen, 128, sizeof(loops->gain_seen));
  loops->start = -1;
  loops->acq_end = -1;
  loops->coarse_end = -1;
  loops->gain_load = -1;
  loops->gain_late_load = -1;
  loops->turn_clock = -1;
  loops->refit_load = -1;
  loops->dec_start = -1;
  loops->sync_clock = -1;
}

void crz_loops_chan_reset(crz_loops *loops, int lanes)
{
  const build_constants *k = constants_for(lanes);
  long phase = (long)loops->phase;

  /* walk the phase home by the shorter way, at most one step per clock */
  phase -= clamp_long(wrap_bits(phase, PHASE_BITS), -k->step, k->step);
  crz_loops_reset(loops);
  loops->phase = (uint32_t)(phase & ((1L << PHASE_BITS) - 1));
}

/* Estimator */

/* Sample as the acquisition tap takes it, with each rail read as plus or minus 33 */
int crz_loops_tap(int code)
{
  if (code == ADC_TOP)
    return RAIL_LEVEL;
  if (code == ADC_BOTTOM)
    return -RAIL_LEVEL;
  return code;
}

/* Level of a magnitude in 1/8 gain code */
static int magnitude_level(long magnitude)
{
  int e = 0;
  long m;

  if (magnitude <= 0)
    return 0;
  while ((magnitude >> (e + 1)) != 0)
    e++;
  m = (magnitude * 64 >> e) - 64;
  return level_exp[e] + level_mant[m];
}

/* Phase in phase units and level of a window from its I and Q sums */
static void cordic(long sum_i, long sum_q, int32_t *tau, int32_t *level)
{
  long x;
  long y;
  long z;
  int i;

  if (sum_i >= 0) {
    x = 8 * sum_i;
    y = 8 * sum_q;
    z = 0;
  } else {
    x = -8 * sum_i;
    y = -8 * sum_q;
    z = 4096;
  }
  for (i = 0; i < 8; i++) {
    long next_x;
    long next_y;

    if (y >= 0) {
      next_x = x + shift_down(y, i);
      next_y = y - shift_down(x, i);
      z += cordic_atan[i];
    } else {
      next_x = x - shift_down(y, i);
      next_y = y + shift_down(x, i);
      z -= cordic_atan[i];
    }
    x = wrap_bits(next_x, 16);
    y = wrap_bits(next_y, 16);
    z &= 8191;
  }
  *tau = (int32_t)((z % 2048) * 512 - (1L << 19));
  *level = magnitude_level(shift_down(x, 3));
}

void crz_loops_estimate(long sum_i, long sum_q, int32_t *tau, int32_t *level)
{
  cordic(sum_i, sum_q, tau, level);
}

int crz_loops_level(long sum_i, long sum_q)
{
  int32_t tau;
  int32_t level;

  crz_loops_estimate(sum_i, sum_q, &tau, &level);
  return level;
}

int crz_loops_ripple(int acq_ripple, int32_t tau)
{
  return (int)shift_down((long)acq_ripple * ripple_cos[((uint32_t)tau >> 14) & 63] + 4, 3);
}

typedef struct {
  long sum_i;
  long sum_q;
  int32_t tau;
  int32_t level;
  int32_t mean;
  int one_gain;
  int shaped;
  int nearly_shaped;
  int balanced;
  int clocks_like;
  int lead_like;
  int railed;
} window_result;

/* Clock c on its own looks like the preamble, in every group */
static int clock_like(const crz_loops *loops, const build_constants *k, long c)
{
  return loops->sum_e[ring(c)] >= 3 * loops->sum_r[ring(c)] &&
         loops->sum_e[ring(c)] >= 3 * k->groups && !loops->unshaped[ring(c)];
}

/* Window of clocks end - C + 1 .. end, judged on its own flags: accepted but for the shape test,
   with its estimates and its shape results */
static int window(const crz_loops *loops, const build_constants *k, long end, window_result *w)
{
  long sum_e = 0;
  long sum_r = 0;
  long applied = 0;
  int unshaped = 0;
  long c;

  if (end - k->clocks + 1 < loops->start)
    return 0;
  w->sum_i = 0;
  w->sum_q = 0;
  w->one_gain = 1;
  w->balanced = 1;
  w->clocks_like = 1;
  w->railed = 0;
  for (c = end - k->clocks + 1; c <= end; c++) {
    if (loops->flagged[ring(c)])
      return 0;
    unshaped += loops->unshaped[ring(c)];
    w->railed |= loops->railed[ring(c)];
    w->sum_i += loops->sum_i[ring(c)];
    w->sum_q += loops->sum_q[ring(c)];
    sum_e += loops->sum_e[ring(c)];
    sum_r += loops->sum_r[ring(c)];
    applied += applied_code(loops, c - 4);
    if (loops->gain_seen[ring(c - 4)] != loops->gain_seen[ring(end - 4)])
      w->one_gain = 0;
  }
  if (sum_e < 3 * sum_r || sum_e < 24)
    return 0;

  /* every group keeps the 2T shape, or all but one group between the first and last clocks */
  w->shaped = unshaped == 0;
  w->nearly_shaped = unshaped <= 1 && !loops->unshaped[ring(end)] &&
                     !loops->unshaped[ring(end - k->clocks + 1)];

  /* the groups of a 2T field agree in sign, those of a sync mark do not */
  if (8 * (labs(w->sum_i) + labs(w->sum_q)) < 7 * sum_e)
    return 0;

  /* five eighths of the mean energy in every clock, and in every group of the first clock */
  for (c = end - k->clocks + 1; c <= end; c++) {
    int g;

    if (8L * k->clocks * loops->sum_e[ring(c)] < 5L * sum_e)
      w->balanced = 0;
    /* the end clocks alone, where a sync mark or a defect edge would show */
    if ((c == end - k->clocks + 1 || c == end) && !clock_like(loops, k, c))
      w->clocks_like = 0;
    if (c == end - k->clocks + 1)
      for (g = 0; g < k->groups; g++)
        if (64L * loops->group_e[ring(c)][g] < 5L * sum_e)
          w->balanced = 0;
  }
  /* the clock before the window can still carry the tail of a sync mark */
  w->lead_like = clock_like(loops, k, end - k->clocks);
  cordic(w->sum_i, w->sum_q, &w->tau, &w->level);
  w->mean = (int32_t)shift_down(applied, k->clock_shift);
  return 1;
}

/* Eighths of a bit toward the nearer bit centre from the ratio of the coarse sums, in phase units */
static int32_t coarse_turn(const build_constants *k, long sum_i, long sum_q)
{
  static const long bound[4] = {105, 68, 39, 13};
  long a = labs(sum_i);
  long b = labs(sum_q);
  int eighths = 0;
  int past;
  int n;

  for (n = 0; n < k->turn_limit; n++)
    if (128 * a <= bound[n] * b || 128 * b <= bound[n] * a)
      eighths++;

  /* the folded angle lies past 45 degrees, so the window's timing offset is positive */
  past = (sum_i >= 0 ? sum_q >= 0 : sum_q <= 0) ? b > a : b < a;
  return (int32_t)((past ? -eighths : eighths) * TURN_UNIT);
}

/* Reference scale of the fit from the coarse sums */
static void scale_coarse(crz_loops *loops, const build_constants *k, long sum_i, long sum_q)
{
  int64_t norm = (int64_t)sum_i * sum_i + (int64_t)sum_q * sum_q;
  int exponent = 0;
  int mantissa = 0;
  int shift;

  if (norm > 0) {
    while ((norm >> (exponent + 1)) != 0)
      exponent++;
    mantissa = (int)((norm * 64) >> exponent) - 64;
  }
  shift = exponent + (k->groups == 2 ? 1 : 0) - 2;
  loops->scaled_i = shift_wide((int64_t)sum_i * table_scale[mantissa], shift);
  loops->scaled_q = shift_wide((int64_t)sum_q * table_scale[mantissa], shift);
}

/* Frequency the zone expects, as phase from the coarse window centre to adc clock a */
static int64_t zone_phase(const crz_loops *loops, const build_constants *k, long a)
{
  return shift_wide((int64_t)loops->freq_zone * (2 * (a - loops->coarse_end) + k->clocks - 1), 1);
}

/* Prediction o_p(a) of the fit for adc clock a */
static int64_t prediction(const crz_loops *loops, const build_constants *k, long a)
{
  if (a < loops->coarse_end + FIT_START + FIT_LEAD)
    return -zone_phase(loops, k, a);
  return loops->predicted[ring(a)];
}

/* Add one clock to the sums of the second fit pass */
static void refit_add(crz_loops *loops, int64_t time, int64_t value)
{
  loops->refit_count++;
  loops->refit_time += time;
  loops->refit_square += time * time;
  loops->refit_sum += value;
  loops->refit_moment += time * value;
}

/* Clock c looks like the preamble on its own and its groups agree in sign */
static int clean_clock(const crz_loops *loops, const build_constants *k, long c)
{
  int slot = ring(c);

  return !loops->flagged[slot] && clock_like(loops, k, c) &&
         8 * (labs(loops->sum_i[slot]) + labs(loops->sum_q[slot])) >= 7L * loops->sum_e[slot];
}

/* Phase of the channel in clock c, from the angle of its own sums less the applied phase */
static int32_t channel_phase(const crz_loops *loops, long c)
{
  int32_t tau;
  int32_t level;

  cordic(loops->sum_i[ring(c)], loops->sum_q[ring(c)], &tau, &level);
  return (int32_t)wrap_bits((long)(tau - applied_code(loops, c - 4)), PHASE_BITS);
}

/* Observation of a clock from its channel phase, taken within half a bit of the zone line */
static int64_t angle_value(const crz_loops *loops, const build_constants *k, int32_t phase, long c)
{
  return shift_wide(
      wrap_bits((long)(phase - loops->coarse_phase + zone_phase(loops, k, c)), PHASE_BITS), 6);
}

/* The clock holds five eighths of the mean clock energy of the coarse window */
static int strong_clock(const crz_loops *loops, const build_constants *k, long energy)
{
  return 8L * k->clocks * energy >= 5L * loops->coarse_energy;
}

/* Keep the first clean clocks of the sector with the phase of the channel in them */
static void keep_clock(crz_loops *loops, const build_constants *k, long c)
{
  int clean = clean_clock(loops, k, c);

  if (c - loops->start < CRZ_LOOP_CLEAN_CLOCKS)
    loops->clean_seen[c - loops->start] = (uint8_t)clean;
  if (loops->store_count >= k->store_size || c - loops->start > k->store_last || !clean)
    return;
  loops->store_phase[loops->store_count] = channel_phase(loops, c);
  loops->store_energy[loops->store_count] = loops->sum_e[ring(c)];
  loops->store_clock[loops->store_count] = c;
  loops->store_count++;
}

/*
 * Add a clean clock between the coarse window and the first fit clock once the clocks after it
 * are known. Every clock from the window to mark_clear - 1 clocks past it must be clean, so a
 * window that ends just before mark A adds no clock of the mark or of its tail.
 */
static void bridge_clock(crz_loops *loops, const build_constants *k, long c)
{
  long x;

  for (x = loops->coarse_end + 1; x < c + k->mark_clear; x++)
    if (!clean_clock(loops, k, x))
      return;
  if (strong_clock(loops, k, loops->sum_e[ring(c)]))
    refit_add(loops, c - loops->coarse_end, angle_value(loops, k, channel_phase(loops, c), c));
}

/*
 * First index of the last run of unclean clocks ahead of the coarse window, or -1, and the index
 * of its last unclean clock. A run holds at least two unclean clocks, and clean stretches of up
 * to mark_merge clocks inside it do not end it. Mark A always gives such a run, and the clean
 * clocks inside mark A at 4 lanes stay within it. A single unclean clock in the noise does not
 * start one.
 */
static long mark_first(const crz_loops *loops, const build_constants *k, long *mark_last)
{
  long last = loops->coarse_end - loops->start - k->clocks;
  long first = -1;
  long mark = -1;
  int count = 0;
  int clean_run = k->mark_merge + 1;
  long j;

  for (j = 0; j <= last && j < CRZ_LOOP_CLEAN_CLOCKS; j++) {
    if (loops->clean_seen[j]) {
      if (clean_run <= k->mark_merge)
        clean_run++;
      continue;
    }
    if (clean_run > k->mark_merge) {
      first = j;
      count = 0;
    }
    if (count < 2)
      count++;
    clean_run = 0;
    if (count >= 2) {
      mark = first;
      *mark_last = j;
    }
  }
  return mark;
}

/*
 * Frequency of the second fit pass over the coarse window, the clocks after it and the stored
 * clocks before mark A, which are taken one per clock from the first fit clock on
 */
static void refit_finish(crz_loops *loops, const build_constants *k)
{
  long mark_last = -1;
  long mark = mark_first(loops, k, &mark_last);
  int clear = k->mark_clear;
  int64_t denominator;
  int64_t numerator;
  int64_t frequency;
  int exponent = 0;
  int mantissa;
  int i;

  /* a run of more than mark_span clocks holds a defect too, so only its own clocks stay out */
  if (mark >= 0 && mark_last - mark >= k->mark_span)
    clear = 1;

  /* replay the stored clocks that end well before the last unclean run */
  for (i = 0; i < loops->store_count; i++) {
    long c = loops->store_clock[i];

    if (loops->coarse_end + FIT_START + i > loops->fit_last)
      break;
    if (c <= loops->coarse_end - 2 * k->clocks - 1 &&
        (mark < 0 || c - loops->start + clear <= mark) &&
        strong_clock(loops, k, loops->store_energy[i]))
      refit_add(loops, c - loops->coarse_end, angle_value(loops, k, loops->store_phase[i], c));
  }

  /* slope with the prior on the zone frequency, through a table of reciprocals */
  denominator = loops->refit_count * (loops->refit_square + k->prior) -
                loops->refit_time * loops->refit_time;
  numerator = loops->refit_count * loops->refit_moment - loops->refit_time * loops->refit_sum;
  while ((denominator >> (exponent + 1)) != 0)
    exponent++;
  mantissa = (int)(((denominator << 8) >> exponent) - 256);
  frequency = shift_wide(numerator * table_inverse[mantissa], exponent + 2);
  loops->refit_value = (int32_t)clamp_long(loops->freq_zone - (long)frequency, -k->freq_range,
                                           k->freq_range);
}

/* Observation of adc clock a against the reference, then the estimate that it completes */
static void fit_clock(crz_loops *loops, const build_constants *k, long a)
{
  long first = loops->coarse_end + FIT_START;
  int n = (int)(a - first + 1);
  int64_t time = a - loops->coarse_end;
  int64_t applied = applied_code(loops, a - 4) - loops->coarse_mean;
  int64_t expected = applied + prediction(loops, k, a);
  int64_t coarse_step = shift_wide(expected, 12);
  int psi = (int)(coarse_step & 1023);
  int difference =
      (int)clamp_long((long)loops->gain_seen[ring(a - 4)] - loops->coarse_gain, -128, 127);
  int64_t cos_ref = shift_wide((int64_t)table_cos[psi] * table_gain[difference + 128], 14);
  int64_t sin_ref = shift_wide((int64_t)table_sin[psi] * table_gain[difference + 128], 14);
  int64_t c = shift_wide(loops->scaled_i * cos_ref - loops->scaled_q * sin_ref, 14);
  int64_t s = shift_wide(loops->scaled_i * sin_ref + loops->scaled_q * cos_ref, 14);
  int64_t offset = (int64_t)loops->sum_q[ring(a)] * c - (int64_t)loops->sum_i[ring(a)] * s;
  int64_t observed = offset + coarse_step * 4096 - applied;
  int64_t zone = zone_phase(loops, k, a);
  int64_t rejected = shift_wide(prediction(loops, k, a) + zone, 6);
  long toward = (c >= 0 ? 1 : -1) * loops->sum_i[ring(a)] +
                (s >= 0 ? 1 : -1) * loops->sum_q[ring(a)];
  int pattern = clock_like(loops, k, a) && toward > 0 && offset < FIT_OUTLIER &&
                offset > -FIT_OUTLIER;
  int64_t value = pattern ? shift_wide(observed + zone, 6) : rejected;

  /* the second pass takes the accepted clocks alone */
  if (pattern && !loops->flagged[ring(a)])
    refit_add(loops, time, value);

  /* add this clock as it looks now */
  loops->fit_sum += value;
  loops->fit_moment += time * value;
  loops->fit_observed[ring(a)] = value;
  loops->fit_rejected[ring(a)] = rejected;
  loops->fit_counted[ring(a)] = 1;

  /* a clock whose flags came in two clocks late leaves the sums now */
  if (a - 2 >= first && loops->fit_counted[ring(a - 2)] && loops->flagged[ring(a - 2)]) {
    int64_t change = loops->fit_rejected[ring(a - 2)] - loops->fit_observed[ring(a - 2)];

    loops->fit_sum += change;
    loops->fit_moment += (time - 2) * change;
    loops->fit_observed[ring(a - 2)] = loops->fit_rejected[ring(a - 2)];
  }

  /* predict the clock that this estimate's code reaches, and the frequency */
  loops->predicted[ring(a + FIT_LEAD)] =
      shift_wide(k->fit_a[n] * loops->fit_sum + k->fit_b[n] * loops->fit_moment, 18) -
      zone_phase(loops, k, a + FIT_LEAD);
  loops->fit_freq = shift_wide(k->fit_c[n] * loops->fit_sum + k->fit_d[n] * loops->fit_moment, 18);
}

/* Group sums and defect flag of this clock's adc samples */
static void record_samples(crz_loops *loops, int lanes, long clock, const crz_live_input *in,
                           const uint8_t *flag)
{
  int slot = ring(clock);
  int i;
  int g;

  loops->sum_i[slot] = 0;
  loops->sum_q[slot] = 0;
  loops->sum_e[slot] = 0;
  loops->sum_r[slot] = 0;
  loops->flagged[slot] = 0;
  loops->railed[slot] = 0;
  loops->unshaped[slot] = 0;
  for (i = 0; i < lanes; i++)
    if (flag[i])
      loops->flagged[slot] = 1;
  for (g = 0; g < lanes / 4; g++) {
    int w[4];
    int r;

    for (i = 0; i < 4; i++) {
      w[i] = in->valid ? crz_loops_tap(in->adc[4 * g + i]) : 0;
      if (w[i] == RAIL_LEVEL || w[i] == -RAIL_LEVEL)
        loops->railed[slot] = 1;
    }
    loops->group_e[slot][g] = (int16_t)(abs(w[0] - w[2]) + abs(w[1] - w[3]));
    if (g == 0) {
      loops->first_i[slot] = (int16_t)(w[0] - w[2]);
      loops->first_q[slot] = (int16_t)(w[3] - w[1]);
    }
    loops->sum_i[slot] += (int16_t)(w[0] - w[2]);
    loops->sum_q[slot] += (int16_t)(w[3] - w[1]);
    loops->sum_e[slot] += loops->group_e[slot][g];
    r = abs(w[0] + w[2]) + abs(w[1] + w[3]);
    loops->sum_r[slot] += (int16_t)r;

    /* keep the 2T shape: E at least twice R */
    if (loops->group_e[slot][g] < 2 * r)
      loops->unshaped[slot]++;
  }
}

/* Decision-directed errors */

/* Lanes with a level over the last valid dec clocks, this one included */
static long level_window(crz_loops *loops, int start, int counted)
{
  if (start) {
    memset(loops->level_lanes, 0, sizeof(loops->level_lanes));
    loops->level_sum = 0;
  }
  loops->level_sum += counted - loops->level_lanes[loops->level_slot];
  loops->level_lanes[loops->level_slot] = (uint8_t)counted;
  loops->level_slot = (loops->level_slot + 1) % CRZ_LOOP_LEVEL_CLOCKS;
  return loops->level_sum;
}

/* Error terms of one dec clock, and the update it asks for (ok is decided by the caller) */
static void dec_errors(crz_loops *loops, int lanes, const crz_live_bank *bank,
                       const crz_live_lanes *dec, crz_loop_update *update)
{
  int x[CRZ_MAX_LANES + 3];
  int y_before;
  int has_before;
  long timing = 0;
  long gain = 0;
  int counted = 0;
  long window;
  int i;

  /* decisions of the last lanes of the previous clock, x[0] in a restart clock, or zeros */
  has_before = loops->previous_valid && !dec->tag.start;
  for (i = 0; i < 3; i++) {
    if (dec->tag.start)
      x[i] = 0;
    else if (dec->restart)
      x[i] = dec->x[0];
    else
      x[i] = has_before ? loops->previous_x[i] : 0;
  }
  for (i = 0; i < lanes; i++)
    x[3 + i] = dec->x[i];
  y_before = loops->previous_y;

  for (i = 0; i < lanes; i++) {
    int a0 = 2 * x[3 + i] - 1;
    int a1 = 2 * x[2 + i] - 1;
    int a2 = 2 * x[1 + i] - 1;
    int a3 = 2 * x[i] - 1;
    long level = bank->target[0] * a0 + bank->target[1] * a1 + bank->target[2] * a2;
    long level_before = bank->target[0] * a1 + bank->target[1] * a2 + bank->target[2] * a3;
    long y = dec->data[i];
    long y_previous = i > 0 ? dec->data[i - 1] : y_before;

    if (i > 0 || (has_before && !loops->previous_erase)) {
      timing += y_previous * level - y * level_before;
      counted += level != 0 || level_before != 0;
    }
    gain += y * level - 16 * level * level;
  }

  /* raise the timing error while few lanes carry a level: tripled below 3/8, doubled below 1/2 */
  window = level_window(loops, dec->tag.start, counted);
  if (window < (long)CRZ_LOOP_LEVEL_CLOCKS * 3 / 8 * lanes)
    timing = clamp_long(3 * timing, -TIMING_ERROR_LIMIT, TIMING_ERROR_LIMIT - 1);
  else if (window < (long)CRZ_LOOP_LEVEL_CLOCKS / 2 * lanes)
    timing *= 2;
  update->timing_error = (int32_t)timing;
  update->gain_error = (int32_t)gain;
}

/* Keep the last lanes of this dec clock for the next one */
static void keep_previous(crz_loops *loops, int lanes, const crz_live_lanes *dec)
{
  int i;

  loops->previous_valid = dec->valid;
  for (i = 0; i < 3; i++)
    loops->previous_x[i] = dec->x[lanes - 3 + i];
  loops->previous_y = dec->data[lanes - 1];
  loops->previous_erase = dec->erase[lanes - 1];
}

/* Sync search of the format unit, bit by bit, for the clock of acq.sync */
static void sync_search(crz_loops *loops, int lanes, long clock, const crz_live_lanes *dec)
{
  crz_fmt_result result;
  int q = -1;
  int i;

  /* a match behind a late detection signals in the next dec clock, if the gate still runs */
  if (loops->sync_clock == SYNC_BEHIND) {
    loops->sync_clock = dec->valid ? clock + 5 : -1;
    return;
  }

  if (!loops->sync_open || !dec->valid)
    return;
  for (i = 0; i < lanes && loops->sync_count < CRZ_LOOP_SYNC_BITS; i++) {
    loops->sync_x[loops->sync_count] = dec->x[i];
    loops->sync_erase[loops->sync_count] = dec->erase[i];
    loops->sync_restart[loops->sync_count] = (uint8_t)(i == 0 && dec->restart);
    loops->sync_count++;
  }

  crz_model_format_sector(loops->sync_x, loops->sync_erase, loops->sync_restart, loops->sync_count,
                          &loops->sync_param, loops->sync_retry, &result);
  if (result.sync_a >= 0)
    q = result.sync_a;
  else if (result.sync_b >= 0)
    q = result.sync_b;
  else if (loops->sync_count > result.window_b_last) {
    loops->sync_open = 0;
    if (loops->sync_retry == CRZ_RETRY_FORCE_SYNC)
      q = result.window_b_last;
  } else if (loops->sync_count >= CRZ_LOOP_SYNC_BITS) {
    loops->sync_open = 0;
  }
  if (q >= 0 && result.preamble >= 0 && q / lanes <= result.preamble / lanes) {
    loops->sync_open = 0;
    loops->sync_clock = SYNC_BEHIND;
  } else if (q >= 0) {
    loops->sync_open = 0;
    loops->sync_clock = loops->dec_start + q / lanes + 5;
  }
}

/* One clock */

/* Start the second pass with the coarse window as C clocks on the zone line */
static void refit_start(crz_loops *loops, const build_constants *k, long clock)
{
  long c;

  loops->refit_count = 0;
  loops->refit_time = 0;
  loops->refit_square = 0;
  loops->refit_sum = 0;
  loops->refit_moment = 0;
  loops->coarse_energy = 0;
  for (c = clock - k->clocks + 1; c <= clock; c++) {
    refit_add(loops, c - clock, 0);
    loops->coarse_energy += loops->sum_e[ring(c)];
  }
}

/* Windows and fit of the acquisition for the adc clock of this step */
static void acquire_clock(crz_loops *loops, const build_constants *k, const crz_live_cfg *cfg,
                          long clock)
{
  long j = clock - loops->start;
  window_result w;
  int accepted = window(loops, k, clock, &w);

  keep_clock(loops, k, clock);

  /* coarse window: the first accepted one up to J_LAST */
  if (loops->coarse_end < 0) {
    /* a window whose fit would be cut short needs its first and last clocks to look like the
       preamble, and so does the clock before it once that clock lies past the same index */
    if (accepted && w.nearly_shaped && w.balanced && w.one_gain && j <= k->last_coarse &&
        (w.clocks_like || j + k->fit_span <= k->fit_latest) &&
        (w.lead_like || j - k->clocks + k->fit_span <= k->fit_latest)) {
      loops->coarse_end = clock;
      loops->fit_last = clock + k->fit_span < loops->start + k->fit_latest
                            ? clock + k->fit_span
                            : loops->start + k->fit_latest;
      loops->coarse_tau = w.tau;
      loops->coarse_mean = w.mean;
      loops->coarse_phase = (int32_t)wrap_bits((long)w.tau - w.mean, PHASE_BITS);
      loops->coarse_gain = loops->gain_seen[ring(clock - 4)];
      scale_coarse(loops, k, w.sum_i, w.sum_q);
      loops->turn = coarse_turn(k, w.sum_i, w.sum_q);
      loops->turn_clock = clock + TURN_DELAY;
      loops->fit_sum = 0;
      loops->fit_moment = 0;
      refit_start(loops, k, clock);
      loops->gain_sum = 0;
      loops->gain_count = 0;
      loops->gain_load = clock + k->gain_span;
      loops->gain_late_load = -1;
      loops->acq_end = loops->fit_last + 1;
    } else if (j == k->last_coarse) {
      loops->measuring = 0;
      loops->acq_end = loops->start + k->last_coarse + NO_WINDOW_LOAD;
      loops->gain_late_load = loops->acq_end;
      loops->gain_late_value = (int32_t)cfg->bank[loops->start_bank].gain_default * 8;
      return;
    }
  }
  if (loops->coarse_end < 0)
    return;

  /* gain values of the windows with one applied code, each later window with every group shaped */
  if (accepted && w.one_gain && (clock == loops->coarse_end || w.shaped)) {
    int32_t level = w.level;
    int32_t value;

    /* read the coarse window without its first group, whose first transitions read high */
    if (clock == loops->coarse_end) {
      long first = clock - k->clocks + 1;
      int32_t tau;

      cordic(w.sum_i - loops->first_i[ring(first)], w.sum_q - loops->first_q[ring(first)], &tau,
             &level);
      level += SEVEN_GROUPS_LEVEL;
    }
    /* leave the ripple in a window with a rail sample, whose clipped peaks read low at any phase */
    if (!w.railed)
      level += crz_loops_ripple(cfg->bank[loops->start_bank].gain_acq_ripple, w.tau);
    value = 8 * loops->gain_seen[ring(clock - 4)] +
            (int32_t)cfg->bank[loops->start_bank].gain_acq_level - level;

    if (clock <= loops->gain_load - k->gain_lead) {
      if (loops->gain_count < GAIN_WINDOWS) {
        loops->gain_sum += value;
        loops->gain_count++;
      }
    } else if (loops->gain_count == 0 && loops->gain_late_load < 0 && clock <= loops->fit_last) {
      loops->gain_late_load = clock + GAIN_LEAD;
      loops->gain_late_value = value;
    }
  }

  /* the second pass takes the clocks between the coarse window and the first fit clock */
  if (clock - k->mark_clear + 1 > loops->coarse_end &&
      clock - k->mark_clear + 1 < loops->coarse_end + FIT_START)
    bridge_clock(loops, k, clock - k->mark_clear + 1);

  /* fit observation and estimate */
  if (clock >= loops->coarse_end + FIT_START && clock <= loops->fit_last)
    fit_clock(loops, k, clock);
}

void crz_loops_step(crz_loops *loops, int lanes, long clock, const crz_live_cfg *cfg,
                    const crz_live_input *in, const uint8_t *flag, const crz_live_lanes *dec,
                    crz_live_output *out)
{
  const build_constants *k = constants_for(lanes);
  const crz_live_bank *start_bank = &cfg->bank[in->tag.bank & 1];
  const crz_live_bank *dec_bank = &cfg->bank[dec->tag.bank & 1];
  crz_loop_update *due = &loops->update[ring(clock - UPDATE_DELAY)];
  crz_loop_update *next = &loops->update[ring(clock)];
  int start = in->valid && in->tag.start;
  int frozen;
  int apply;
  int following = 0;
  long freq = freq_of(loops);
  long next_phase;
  long next_applied;
  long next_correction;
  long next_integrator;
  long next_gain;
  long proportional = 0;
  long increment;
  int64_t target = 0;
  int gear = loops->gear_seen;
  int gear_ki;

  /* registers visible in this clock */
  out->gain_code = (uint8_t)(loops->gain >> 12);
  out->phase_code = (uint8_t)(loops->phase >> 13);
  out->freq = (int32_t)freq;
  loops->applied_seen[ring(clock)] = loops->applied;
  loops->gain_seen[ring(clock)] = out->gain_code;
  record_samples(loops, lanes, clock, in, flag);

  /* integral gear: the design scales the integral term in the clock before it is applied */
  loops->gear_seen = loops->gear_left;
  gear_ki = gear > GEAR_SECOND ? 2 : gear > 0 ? 1 : 0;

  /* update asked for by this dec clock, before this clock's start is counted */
  memset(next, 0, sizeof(*next));
  if (dec->valid) {
    int erased = 0;
    int track;
    long index = dec->tag.start ? 0 : clock - loops->dec_start;
    int i;

    for (i = 0; i < lanes; i++)
      erased |= dec->erase[i];
    dec_errors(loops, lanes, dec_bank, dec, next);
    next->ok = !erased && dec->tag.retry != RETRY_FROZEN && loops->start >= 0 &&
               loops->acq_end >= 0 && loops->acq_end < clock && !dec->tag.start &&
               loops->dec_start >= 0 &&
               index >= loops->acq_end - loops->start + 12;
    track = loops->track && loops->acq_end >= 0 &&
            index >= loops->acq_end - loops->start + 12 + ACQUIRE_CLOCKS;
    next->kp = track ? dec_bank->kp_trk_shift : dec_bank->kp_acq_shift;
    next->ki = track ? dec_bank->ki_trk_shift : dec_bank->ki_acq_shift;
    next->gain_shift = track ? dec_bank->gain_trk_shift : dec_bank->gain_acq_shift;
  }

  /* freeze of this clock */
  if (start)
    frozen = cfg->timing_freeze || in->tag.retry == RETRY_FROZEN;
  else
    frozen = cfg->timing_freeze || loops->sector_frozen;

  /* target of a fit clock, from the estimate of the clock before */
  if (!start && loops->measuring && loops->coarse_end >= 0 &&
      clock >= loops->coarse_end + FIT_START && clock <= loops->fit_last + 1) {
    following = 1;
    target = 4096 - ((int64_t)loops->coarse_phase + prediction(loops, k, clock + FIT_LEAD - 1));
  }

  /* windows and fit of this clock's samples */
  if (!start && loops->measuring)
    acquire_clock(loops, k, cfg, clock);

  /* decision-directed update due in this clock */
  apply = due->ok && !start && loops->adc_starts == loops->dec_starts;
  if (apply && !frozen)
    proportional = -shift_down((long)due->timing_error * 8, due->kp);

  /* phase advance */
  next_phase = loops->phase;
  next_applied = loops->applied;
  next_correction = loops->correction;
  next_integrator = loops->freq_integrator;
  if (!frozen) {
    if (following) {
      increment = clamp_long(wrap_bits((long)(target - loops->applied), PHASE_BITS), -k->step,
                             k->step);
    } else if (apply) {
      increment = clamp_long(freq + proportional, -k->step, k->step);
    } else {
      /* the turn from the coarse sums takes the place of R in its clock */
      long pending = clock == loops->turn_clock && !start ? loops->turn : loops->correction;

      increment = clamp_long(freq + pending, -k->step, k->step);
      next_correction = freq + pending - increment;
    }
    next_phase = (loops->phase + (unsigned long)increment) & ((1UL << PHASE_BITS) - 1);
    next_applied = wrap_bits(loops->applied + increment, 26);
    if (apply) {
      next_integrator = clamp_long(loops->freq_integrator -
                                       shift_down((long)due->timing_error * 128,
                                                  due->ki > gear_ki ? due->ki - gear_ki : 0),
                                   -INTEGRATOR_LIMIT, INTEGRATOR_LIMIT - 1);
      if (loops->gear_left > 0)
        loops->gear_left--;
    }
  }
  next_gain = loops->gain;
  if (apply && !cfg->gain_freeze)
    next_gain = clamp_long((long)loops->gain - shift_down((long)due->gain_error * 16,
                                                           due->gain_shift),
                           0, GAIN_LIMIT);

  /* frequency load at the end of the fit */
  if (!start && loops->measuring && loops->coarse_end >= 0 &&
      clock == loops->fit_last + 1) {
    if (!frozen) {
      next_integrator = clamp_long(loops->freq_zone - (long)loops->fit_freq, -k->freq_range,
                                   k->freq_range) * 256;
      next_correction = 0;
      loops->gear_left = GEAR_UPDATES;
    }
    refit_finish(loops, k);
    loops->refit_load = loops->fit_last + REFIT_DELAY;
    loops->measuring = 0;
  }

  /* frequency of the second pass, with the phase that the first frequency left since its load */
  if (!start && clock == loops->refit_load) {
    if (!frozen) {
      next_integrator = (long)loops->refit_value * 256;
      next_correction = (loops->refit_value - freq) * (REFIT_DELAY - 1);
      loops->gear_left = GEAR_UPDATES;
    }
    loops->refit_load = -1;
  }

  /* gain loads: the average of the early windows, or one late window, or the zone default */
  if (!start && loops->start >= 0 && !cfg->gain_freeze) {
    if (loops->coarse_end >= 0 && clock == loops->gain_load && loops->gain_count > 0) {
      int64_t mean = shift_wide(loops->gain_sum * table_reciprocal[loops->gain_count], 15);

      next_gain = clamp_long((long)shift_wide(mean + 4, 3), 0, 255) << 12;
    }
    if (clock == loops->gain_late_load)
      next_gain = clamp_long((long)shift_wide((int64_t)loops->gain_late_value + 4, 3), 0, 255)
                  << 12;
  }

  /* between sectors the code returns to the next sector's zone default, or to the held code */
  if ((!in->valid || start) && !cfg->gain_freeze) {
    int bank = start ? in->tag.bank & 1 : in->next_bank & 1;
    int retry = start ? in->tag.retry : in->next_retry;

    next_gain = (long)(retry == RETRY_FROZEN ? loops->held_code : cfg->bank[bank].gain_default)
                << 12;
  }
  if (in->valid)
    loops->held_code = out->gain_code;

  /* sector start */
  if (start) {
    loops->sector_frozen = in->tag.retry == RETRY_FROZEN;
    loops->gear_left = 0;
    loops->measuring = 0;
    loops->gain_load = -1;
    loops->gain_late_load = -1;
    loops->turn_clock = -1;
    loops->refit_load = -1;
    loops->store_count = 0;
    if (!loops->sector_frozen) {
      if (!cfg->timing_freeze) {
        next_integrator = clamp_long(start_bank->freq_default, -FREQ_LIMIT, FREQ_LIMIT - 1) * 256;
        next_correction = 0;
      }
      loops->freq_zone = (int32_t)clamp_long(start_bank->freq_default, -FREQ_LIMIT, FREQ_LIMIT - 1);
      loops->start = clock;
      loops->start_bank = in->tag.bank & 1;
      loops->measuring = 1;
      loops->acq_end = -1;
      loops->coarse_end = -1;
      memset(loops->fit_counted, 0, sizeof(loops->fit_counted));
      keep_clock(loops, k, clock);
    }
  }

  loops->phase = (uint32_t)next_phase;
  loops->applied = (int32_t)next_applied;
  loops->correction = (int32_t)next_correction;
  loops->freq_integrator = (int32_t)next_integrator;
  loops->gain = (uint32_t)next_gain;

  /* acquire mode from a dec start, track from the clock after acq.sync */
  if (dec->valid && dec->tag.start) {
    loops->track = 0;
    loops->dec_start = clock;
    loops->sync_open = 1;
    loops->sync_count = 0;
    loops->sync_clock = -1;
    loops->sync_retry = dec->tag.retry;
    loops->sync_param = dec_bank->fmt;
  }
  sync_search(loops, lanes, clock, dec);
  if (loops->sync_clock >= 0 && clock >= loops->sync_clock)
    loops->track = 1;

  if (dec->valid)
    keep_previous(loops, lanes, dec);
  else
    loops->previous_valid = 0;
  if (start)
    loops->adc_starts++;
  if (dec->valid && dec->tag.start)
    loops->dec_starts++;
}
