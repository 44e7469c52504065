/* Gain and timing loop model */

#include <stdlib.h>
#include <string.h>

#include "crz_model_read.h"

#define PHASE_BITS 20
#define FREQ_LIMIT (1L << 15)
#define INTEGRATOR_LIMIT (1L << 23)
#define GAIN_LIMIT ((1L << 20) - 1)
#define UPDATE_DELAY 5
#define ACQUIRE_CLOCKS 100
#define RETRY_FROZEN 3
#define SYNC_BEHIND (-2)

static const int cordic_atan[8] = {1024, 605, 319, 162, 81, 41, 20, 10};

static const int level_exp[12] = {0,    482,  963,  1445, 1927, 2408,
                                  2890, 3372, 3853, 4335, 4816, 5298};

static const int level_mant[64] = {
    0,   11,  21,  32,  42,  52,  62,  72,  82,  91,  101, 110, 119, 128, 137, 146,
    155, 164, 172, 181, 189, 197, 205, 213, 221, 229, 237, 245, 252, 260, 267, 274,
    282, 289, 296, 303, 310, 317, 324, 331, 337, 344, 351, 357, 364, 370, 376, 383,
    389, 395, 401, 407, 413, 419, 425, 431, 437, 443, 448, 454, 460, 465, 471, 476};

typedef struct {
  int clocks;
  int look;
  int last_end;
  int distance;
  int gap_distance;
  long rate_second;
  long rate_gap;
  long lead_second_rate;
  long lead_gap_rate;
  int lead_first;
  int lead_second;
  long step;
  long freq_range;
} build_constants;

static build_constants constants_for(int lanes)
{
  build_constants k;

  if (lanes == 8) {
    k.clocks = 4;
    k.look = 1;
    k.last_end = 23;
    k.distance = 12;
    k.gap_distance = 24;
  } else {
    k.clocks = 8;
    k.look = 2;
    k.last_end = 47;
    k.distance = 16;
    k.gap_distance = 64;
  }
  k.lead_first = 23 + k.clocks;
  k.lead_second = 25 + k.clocks;

  /* divide by the window distances through rounded constant products */
  k.rate_second = ((1L << 16) / k.distance + 1) / 2;
  k.rate_gap = ((1L << 16) / k.gap_distance + 1) / 2;
  k.lead_second_rate = ((1L << 16) * k.lead_second / k.distance + 1) / 2;
  k.lead_gap_rate = ((1L << 16) * k.lead_second / k.gap_distance + 1) / 2;
  k.step = (2L * lanes) << 13;
  k.freq_range = 1536L * lanes;
  return k;
}

/* Arithmetic helpers */

static long shift_down(long value, int bits)
{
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

static int ring(long clock)
{
  return (int)(((clock % CRZ_LOOP_RING) + CRZ_LOOP_RING) % CRZ_LOOP_RING);
}

static long freq_of(const crz_loops *loops)
{
  return shift_down(loops->freq_integrator, 8);
}

void crz_loops_reset(crz_loops *loops)
{
  memset(loops, 0, sizeof(*loops));
  loops->gain = 128UL << 12;
  loops->start = -1;
  loops->acq_end = -1;
  loops->first_end = -1;
  loops->dec_start = -1;
  loops->sync_clock = -1;
}

/* Estimator */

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

/* Window of clocks end - C + 1 .. end: accepted, with its phase, level and applied phase */
static int window(const crz_loops *loops, const build_constants *k, long end, int32_t *tau,
                  int32_t *level, int32_t *mean)
{
  long sum_i = 0;
  long sum_q = 0;
  long sum_e = 0;
  long sum_r = 0;
  long applied = 0;
  long c;

  if (end - k->clocks + 1 - loops->start < 5)
    return 0;
  for (c = end - k->clocks + 1; c <= end + k->look; c++)
    if (loops->flagged[ring(c)])
      return 0;
  for (c = end - k->clocks + 1; c <= end; c++) {
    sum_i += loops->sum_i[ring(c)];
    sum_q += loops->sum_q[ring(c)];
    sum_e += loops->sum_e[ring(c)];
    sum_r += loops->sum_r[ring(c)];
    applied += loops->applied_seen[ring(c - 4)];
  }
  if (sum_e < 3 * sum_r || sum_e < 48)
    return 0;
  cordic(sum_i, sum_q, tau, level);
  *mean = (int32_t)shift_down(applied, k->clocks == 4 ? 2 : 3);
  return 1;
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
  for (i = 0; i < lanes; i++)
    if (flag[i])
      loops->flagged[slot] = 1;
  for (g = 0; g < lanes / 4; g++) {
    int w[4];
    for (i = 0; i < 4; i++)
      w[i] = in->valid ? in->adc[4 * g + i] : 0;
    loops->sum_i[slot] += (int16_t)(w[0] - w[2]);
    loops->sum_q[slot] += (int16_t)(w[3] - w[1]);
    loops->sum_e[slot] += (int16_t)(abs(w[0] - w[2]) + abs(w[1] - w[3]));
    loops->sum_r[slot] += (int16_t)(abs(w[0] + w[2]) + abs(w[1] + w[3]));
  }
}

/* Decision-directed errors */

/* Error terms of one dec clock, and the update it asks for (ok is decided by the caller) */
static void dec_errors(const crz_loops *loops, int lanes, const crz_live_bank *bank,
                       const crz_live_lanes *dec, crz_loop_update *update)
{
  int x[CRZ_MAX_LANES + 3];
  int y_before;
  int has_before;
  long timing = 0;
  long gain = 0;
  int i;

  /* decisions of the last lanes of the previous clock, or zeros */
  has_before = loops->previous_valid && !dec->tag.start;
  for (i = 0; i < 3; i++)
    x[i] = has_before ? loops->previous_x[i] : 0;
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

    if (i > 0 || (has_before && !loops->previous_erase))
      timing += y_previous * level - y * level_before;
    gain += y * level - 16 * level * level;
  }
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
    loops->sync_count++;
  }

  crz_model_format_sector(loops->sync_x, loops->sync_erase, loops->sync_count,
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

void crz_loops_step(crz_loops *loops, int lanes, long clock, const crz_live_cfg *cfg,
                    const crz_live_input *in, const uint8_t *flag, const crz_live_lanes *dec,
                    crz_live_output *out)
{
  build_constants k = constants_for(lanes);
  const crz_live_bank *start_bank = &cfg->bank[in->tag.bank & 1];
  const crz_live_bank *dec_bank = &cfg->bank[dec->tag.bank & 1];
  crz_loop_update *due = &loops->update[ring(clock - UPDATE_DELAY)];
  crz_loop_update *next = &loops->update[ring(clock)];
  int start = in->valid && in->tag.start;
  int frozen;
  int apply;
  long freq = freq_of(loops);
  long next_phase;
  long next_applied;
  long next_correction;
  long next_integrator;
  long next_gain;
  long proportional = 0;
  long increment;
  int32_t tau;
  int32_t level;
  int32_t mean;

  /* registers visible in this clock */
  out->gain_code = (uint8_t)(loops->gain >> 12);
  out->phase_code = (uint8_t)(loops->phase >> 13);
  out->freq = (int32_t)freq;
  loops->applied_seen[ring(clock)] = loops->applied;
  record_samples(loops, lanes, clock, in, flag);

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

  /* measurement windows whose look-ahead ends in this clock */
  if (!start && loops->measuring) {
    long end = clock - k.look;

    if (loops->first_end < 0 && end <= loops->start + k.last_end) {
      if (window(loops, &k, end, &tau, &level, &mean)) {
        loops->first_end = end;
        loops->first_tau = tau;
        loops->first_level = level;
        loops->first_mean = mean;
        loops->acq_end = end + k.gap_distance + 8;
      } else if (end == loops->start + k.last_end) {
        loops->measuring = 0;
        loops->acq_end = loops->start + k.last_end + 7;
      }
    } else if (loops->first_end >= 0 && (end == loops->first_end + k.distance ||
                                         end == loops->first_end + k.gap_distance)) {
      loops->second_ok = (uint8_t)window(loops, &k, end, &tau, &level, &mean);
      loops->second_tau = tau;
      loops->second_mean = mean;
    }
  }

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
    if (apply) {
      increment = clamp_long(freq + proportional, -k.step, k.step);
    } else {
      increment = clamp_long(freq + loops->correction, -k.step, k.step);
      next_correction = freq + loops->correction - increment;
    }
    next_phase = (loops->phase + (unsigned long)increment) & ((1UL << PHASE_BITS) - 1);
    next_applied = wrap_bits(loops->applied + increment, 26);
    if (apply)
      next_integrator = clamp_long(loops->freq_integrator -
                                       shift_down((long)due->timing_error * 128, due->ki),
                                   -INTEGRATOR_LIMIT, INTEGRATOR_LIMIT - 1);
  }
  next_gain = loops->gain;
  if (apply && !cfg->gain_freeze)
    next_gain = clamp_long((long)loops->gain - shift_down((long)due->gain_error * 16,
                                                           due->gain_shift),
                           0, GAIN_LIMIT);

  /* acquisition loads */
  if (!start && loops->measuring && loops->first_end >= 0) {
    long first = loops->first_end;

    if (clock == first + 7 && !frozen)
      next_correction = -wrap_bits(loops->first_tau - loops->first_mean + freq -
                                       shift_down(freq * k.lead_first, 1) + loops->applied,
                                   20);
    if (clock == first + 9 && !cfg->gain_freeze) {
      long delta = shift_down((long)cfg->bank[loops->start_bank].gain_acq_level - loops->first_level + 4, 3);
      next_gain = clamp_long((long)(loops->gain >> 12) + delta, 0, 255) << 12;
    }
    if (clock == first + k.distance + 8 || clock == first + k.gap_distance + 8) {
      int gap = clock == first + k.gap_distance + 8;

      long drift = wrap_bits((long)loops->second_tau - loops->first_tau -
                                 ((long)loops->second_mean - loops->first_mean),
                             20);
      long estimate = shift_down(-drift * (gap ? k.rate_gap : k.rate_second), 15);
      long lead = shift_down(drift * (gap ? k.lead_gap_rate : k.lead_second_rate), 16);

      /* drop an estimate outside the build's frequency range */
      if (loops->second_ok && !frozen && labs(estimate) <= k.freq_range) {
        next_integrator = estimate * 256;
        next_correction = -wrap_bits(loops->second_tau - loops->second_mean + freq + lead +
                                         loops->applied,
                                     20);
      }
      if (gap)
        loops->measuring = 0;
    }
  }

  /* sector start */
  if (start) {
    loops->sector_frozen = in->tag.retry == RETRY_FROZEN;
    loops->measuring = 0;
    if (!loops->sector_frozen) {
      if (!cfg->timing_freeze) {
        next_integrator = clamp_long(start_bank->freq_default, -FREQ_LIMIT, FREQ_LIMIT - 1) * 256;
        next_correction = 0;
        next_applied = 0;
      }
      if (!cfg->gain_freeze)
        next_gain = (long)start_bank->gain_default << 12;
      loops->start = clock;
      loops->start_bank = in->tag.bank & 1;
      loops->measuring = 1;
      loops->acq_end = -1;
      loops->first_end = -1;
      loops->second_ok = 0;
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
