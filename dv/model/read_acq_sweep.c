/* Acquisition sweep of the read model */

#include <limits.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define SWEEP_TRACK_BITS (1 << 17)
#define SWEEP_POSITION 4096
#define SWEEP_LEAD_CLOCKS 4
#define SWEEP_USER_DENSITY 2.0
#define SWEEP_SNR 23.0
#define SWEEP_RESULT_CLOCKS 200000
#define SWEEP_JITTER_TARGET 0.03
#define SWEEP_SLIP_LIMIT 0.5
#define LOCK_SAMPLES 8
#define LOCK_PHASE 0.125
#define LOCK_GAIN_DB 1.0
#define TRACE_CLOCKS 100
#define COARSE_SAMPLES 32
#define STEP_PAIRS 6
#define READ_HOLD_MAX ((CRZ_SECTOR_BITS + 3) / 4 + 16)
#define IDLE_CLOCKS 20
#define SWING_PAIRS 16
#define SWING_GAP 400
#define SWING_LEAD_MAX 32
#define PHASE_STEPS 8
#define PR4_ADC_SCALE 12.0
#define PR4_NOISE_CODES 0.5
#define DEFECT_BITS 128
#define DEFECT_LAST_START (CRZ_PREAMBLE_BITS - 1)
#define DEFECT_LAST_LEAD 32
#define ASPERITY_CODES 30.0
#define ASPERITY_DECAY (1 << 20)
#define LOADED_THRESHOLD_SCALE 1.75
#define FREQ_PER_PPM (1048576.0 * 1e-6)
#define MARK_BITS 32
#define HANDOVER_FROM 2

typedef struct {
  int lanes;
  int model;
  int chan;
  int gain_default;
  uint32_t words[CRZ_SECTOR_WORDS];
  long track_position;
  double read_offset;
  double gain_error_db;

  /* codes of the model, on the AFE pins and driven in the last three clocks */
  int code_gain;
  int code_phase;
  int pin_gain;
  int pin_phase;
  int driven_gain[3];
  int8_t adc[CRZ_MAX_LANES];
  int gate;
  int gate_seen;
  long clock;

  /* sampling instants, ADC codes and applied gain of the last gate */
  double instant[READ_HOLD_MAX * CRZ_MAX_LANES];
  int8_t sample[READ_HOLD_MAX * CRZ_MAX_LANES];
  int gain[READ_HOLD_MAX];
  int samples;

  /* clocks with the gate low before the next read aligns the channel, and the last gap */
  int idle_clocks;
  long gate_fall;
  long gap;
  int gate_clocks;
  int trace;

  /* frequency register after the start load and its first new value, the frequency handed over */
  int gate_freq;
  int handed_freq;
  int handed_clock;

  /* phase code after the start load and the clock of its first step, the first fit target */
  int gate_phase;
  int first_step;

  /* gate sample on which the preamble must start, or -1 for the nearest clock */
  int preamble_at;

  /* track offset just past the lock samples, which also give the reference of the drift */
  int lock_end;

  /* gates that rose before the codes of their alignment reached the AFE */
  int early_gates;
  /* zone of the top-level tests on the reference channel */
  uint32_t reference_zone[CRZ_ZONE_WORDS];

  /* zone in both banks of the model */
  uint32_t zone[CRZ_ZONE_WORDS];

  /* ADC codes per unit of readback, and the defect fields of the filed case in swing zones */
  double adc_scale;
  int defect_zone;

  /* phase code and frequency visible in each gate clock */
  int phase_trace[READ_HOLD_MAX];
  int freq_trace[READ_HOLD_MAX];
} sweep_state;

typedef struct {
  int gain_locked;
  int phase_locked;
  int slipped;
  int good;
  double lock_gain_error;
  double lock_phase_error;
  double jitter_rms;
  double jitter_mean;
  double drift;
  int result;
  int sync_a;
  int sync_b;
  int freq;
  int coarse_clipped;
  int preamble_clipped;
  int preamble_sample;
  int frame_start;
  int retained;
  int global_iters;
  int local_iters;
  int erased_bits;
  int corrected_bits;
} sweep_point;

/* Model half of a clock: the samples of the clock go in and the codes come out */
static void model_clock(sweep_state *state)
{
  int32_t loops[3];
  double instant[CRZ_MAX_LANES];
  int start = state->gate && !state->gate_seen;
  int i;

  crz_read_port(state->model, 1);
  crz_read_clock(state->model, 1, 0, state->gate, start, 0, 0, state->adc);
  crz_read_loops(state->model, loops);
  state->gate_seen = state->gate;
  state->code_gain = loops[0];
  state->code_phase = loops[1];

  /* record the samples of this clock with the gain the AFE applied to them */
  if (state->gate && state->gate_clocks < READ_HOLD_MAX) {
    double error = 0.0;

    crz_chan_instants(state->chan, instant);
    for (i = 0; i < state->lanes; i++) {
      state->sample[state->samples] = state->adc[i];
      state->instant[state->samples++] = instant[i];
      error += crz_chan_timing_error(instant[i]) / state->lanes;
    }
    if (state->trace && state->gate_clocks < TRACE_CLOCKS)
      printf("trace: adc clock %d, applied gain %d, timing error %.3f T, gain code %d, "
             "phase code %d, freq %d\n",
             state->gate_clocks, state->driven_gain[2], error, loops[0], loops[1], loops[2]);
    state->phase_trace[state->gate_clocks] = loops[1];
    state->freq_trace[state->gate_clocks] = loops[2];
    if (state->gate_clocks <= HANDOVER_FROM) {
      state->gate_freq = loops[2];
      state->handed_clock = -1;
      state->gate_phase = loops[1];
      state->first_step = -1;
    } else {
      if (state->handed_clock < 0 && loops[2] != state->gate_freq) {
        state->handed_freq = loops[2];
        state->handed_clock = state->gate_clocks;
      }
      if (state->first_step < 0 && loops[1] != state->gate_phase)
        state->first_step = state->gate_clocks;
    }
    state->gain[state->gate_clocks++] = state->driven_gain[2];
  }
}

/*
 * AFE half of a clock. The design register shows the model's codes one clock later, and the
 * AFE applies them to the samples of two calls later, so the samples that the model takes in
 * clock n carry the gain of its output in clock n-4.
 */
static void afe_clock(sweep_state *state)
{
  crz_chan_clock(state->chan, state->pin_gain, state->pin_phase, state->adc);
  state->driven_gain[2] = state->driven_gain[1];
  state->driven_gain[1] = state->driven_gain[0];
  state->driven_gain[0] = state->pin_gain;
  state->pin_gain = state->code_gain;
  state->pin_phase = state->code_phase;
  state->clock++;
}

static void sweep_clock(sweep_state *state)
{
  model_clock(state);
  afe_clock(state);
}

/* Write one sector of random words to the track */
static void write_sector(sweep_state *state, crz_rng *rng)
{
  static uint8_t nrz[CRZ_SECTOR_BITS];
  static uint8_t precomp[CRZ_SECTOR_BITS];
  static const uint8_t table[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int w;

  for (w = 0; w < CRZ_SECTOR_WORDS; w++)
    state->words[w] = (uint32_t)(crz_rng_next(rng) >> 32);
  crz_model_write_sector(state->words, table, 0, nrz, precomp);
  state->track_position = SWEEP_POSITION;
  crz_chan_write(state->chan, (int)state->track_position, CRZ_SECTOR_BITS, nrz, NULL);
}

/*
 * Drop the whole bits that earlier preamble slides left in the read offset. Otherwise the gate
 * can rise before the codes of the new alignment reach the AFE.
 */
static void centre_offset(sweep_state *state)
{
  state->read_offset -= floor(state->read_offset + 0.5);
  crz_chan_set(state->chan, "read_offset", state->read_offset);
}

/* Read the sector once, with the first gate sample at initial_phase from its bit centre */
static void read_sector(sweep_state *state, double initial_phase)
{
  int lanes = state->lanes;
  int lead = state->preamble_at > SWEEP_LEAD_CLOCKS * lanes ? state->preamble_at
                                                             : SWEEP_LEAD_CLOCKS * lanes;
  int hold = (CRZ_SECTOR_BITS + lead + lanes - 1) / lanes + 4;
  double base = (double)(state->track_position - (SWEEP_LEAD_CLOCKS + 10) * lanes);
  double target = (double)(state->track_position - SWEEP_LEAD_CLOCKS * lanes) + 0.5 - lanes / 2.0;
  double shift;
  int aligned;
  int n;

  if (state->preamble_at >= 0)
    centre_offset(state);
  for (n = 0; n < state->idle_clocks; n++)
    sweep_clock(state);
  crz_chan_read_begin(state->chan, base);
  for (aligned = 0;; aligned++) {
    model_clock(state);
    if (crz_chan_next_instant(state->chan) >= target)
      break;
    afe_clock(state);
  }

  /*
   * The channel restarts its code pipeline at the alignment. A gate that rises sooner would
   * sample its first clocks at a phase code that the loops never drove.
   */
  if (aligned < CRZ_CHAN_CODE_LATENCY) {
    printf("TEST FAILED: gate rose %d clocks after the channel alignment, before the loop codes "
           "reached the AFE\n", aligned);
    state->early_gates++;
  }

  /* move the first sample of the gate to the requested offset */
  shift = initial_phase - crz_chan_timing_error(crz_chan_next_instant(state->chan));
  shift -= floor(shift + 0.5);

  /* slide the track by whole bits so that the preamble starts on the requested sample */
  if (state->preamble_at >= 0) {
    double first = crz_chan_next_instant(state->chan) + shift;
    long at = (long)ceil((double)state->track_position - first);

    shift += (double)(at - state->preamble_at);
  }
  state->read_offset += shift;
  crz_chan_set(state->chan, "read_offset", state->read_offset);
  afe_clock(state);

  state->samples = 0;
  state->gate_clocks = 0;
  state->gap = state->clock - state->gate_fall;
  state->gate = 1;
  for (n = 0; n < hold; n++)
    sweep_clock(state);
  state->gate = 0;
  state->gate_fall = state->clock;
}

/* Lock at the end of the preamble, jitter over the data field and drift */
static void measure_timing(const sweep_state *state, sweep_point *point)
{
  double reference = 0.0;
  double sum = 0.0;
  double square = 0.0;
  long count = 0;
  int lock_count = 0;
  int lock_seen = 0;
  int k;

  point->phase_locked = 1;
  point->gain_locked = 1;
  point->lock_phase_error = 0.0;
  point->lock_gain_error = 0.0;
  point->drift = 0.0;
  point->coarse_clipped = 0;
  point->preamble_clipped = 0;
  point->preamble_sample = -1;
  for (k = 0; k < state->samples; k++) {
    double instant = state->instant[k];
    long offset;
    double error;
    int clipped = state->sample[k] == 31 || state->sample[k] == -32;

    /* spoil the jitter on a sample without a finite instant, so the point is missed */
    if (!isfinite(instant)) {
      sum = NAN;
      continue;
    }
    offset = (long)floor(instant) - state->track_position;
    error = crz_chan_timing_error(instant);

    if (offset == 0 && point->preamble_sample < 0)
      point->preamble_sample = k;

    /* count ADC samples on the rails in the first window and the whole preamble */
    if (offset >= 0 && offset < COARSE_SAMPLES)
      point->coarse_clipped += clipped;
    if (offset >= 0 && offset < CRZ_PREAMBLE_BITS)
      point->preamble_clipped += clipped;

    if (offset >= state->lock_end - LOCK_SAMPLES && offset < state->lock_end) {
      double gain_error = 0.1 * (state->gain[k / state->lanes] - state->gain_default) +
                          state->gain_error_db;
      lock_count++;
      if (!(fabs(error) <= LOCK_PHASE))
        point->phase_locked = 0;
      if (!(fabs(gain_error) <= LOCK_GAIN_DB))
        point->gain_locked = 0;
      if (fabs(error) > fabs(point->lock_phase_error))
        point->lock_phase_error = error;
      if (fabs(gain_error) > fabs(point->lock_gain_error))
        point->lock_gain_error = gain_error;
      lock_seen = 1;
      reference = instant - k;
    }
    if (lock_seen && fabs(instant - k - reference) > point->drift)
      point->drift = fabs(instant - k - reference);
    if (offset >= CRZ_DATA_OFFSET && offset < CRZ_DATA_OFFSET + CRZ_DATA_BITS) {
      sum += error;
      square += error * error;
      count++;
    }
  }
  if (lock_count == 0 || count < CRZ_DATA_BITS / 2) {
    printf("measure: %d preamble and %ld data samples in the gate\n", lock_count, count);
    point->phase_locked = 0;
    point->gain_locked = 0;
    count = count == 0 ? 1 : count;
  }
  point->jitter_mean = sum / count;
  point->jitter_rms = square / count - point->jitter_mean * point->jitter_mean;
  point->jitter_rms = point->jitter_rms > 0.0 ? sqrt(point->jitter_rms) : point->jitter_rms;
  if (point->jitter_rms < 0.0)
    point->jitter_rms = 0.0;
  point->slipped = point->drift > SWEEP_SLIP_LIMIT;
}

/* Wait for the model's status of the gate and compare its data with the written words */
static int read_result(sweep_state *state, sweep_point *point)
{
  static uint32_t words[CRZ_SECTOR_WORDS];
  uint32_t status[2];
  int32_t info[16];
  int32_t loops[3];
  int waited;

  for (waited = 0; waited < SWEEP_RESULT_CLOCKS; waited++) {
    if (crz_read_next(state->model, status, words, info) == 1)
      break;
    sweep_clock(state);
  }
  if (waited == SWEEP_RESULT_CLOCKS)
    return -1;
  crz_read_loops(state->model, loops);
  point->result = (int)((status[0] >> 21) & 15);
  point->sync_a = info[4];
  point->sync_b = info[5];
  point->freq = loops[2];
  point->frame_start = info[3];
  point->retained = (int)((status[0] >> 25) & 1);
  point->global_iters = (int)((status[0] >> 26) & 3);
  point->local_iters = (int)((status[0] >> 28) | ((status[1] & 3) << 4));
  point->erased_bits = (int)((status[1] >> 2) & 0x3FFF);
  point->corrected_bits = (int)(status[1] >> 16);
  point->good = point->result == CRZ_RESULT_GOOD &&
                memcmp(words, state->words, sizeof(words)) == 0;
  return 0;
}

static const char *result_name(int result)
{
  switch (result) {
  case CRZ_RESULT_GOOD:
    return "GOOD";
  case CRZ_RESULT_UNCORRECTABLE:
    return "UNCORRECTABLE";
  case CRZ_RESULT_SYNC_MISSED:
    return "SYNC_MISSED";
  case CRZ_RESULT_OVERRUN:
    return "OVERRUN";
  case CRZ_RESULT_GATE_ERROR:
    return "GATE_ERROR";
  case CRZ_RESULT_ABORTED:
    return "ABORTED";
  default:
    return "OTHER";
  }
}

/* Names of the channels by the code of the defect, gain-phase and point sweeps, and of the defects */
static const char *const channel_names[4] = {"reference", "PR4", "Lorentzian", "narrow Lorentzian"};
static const char *const kind_names[3] = {"dropout", "asperity", "none"};

static void usage(void)
{
  fprintf(stderr, "usage: read_acq_sweep lanes [full|corners|steps|defect|swing|gain_phase|"
                  "gain_phase_dense] [seed] [point to trace] [stride] [part] [parts] "
                  "[reference|pr4|lorentzian|narrow]\n"
                  "       read_acq_sweep lanes point seed dropout|asperity|none start lead ppm "
                  "phase reference|pr4|lorentzian|narrow [gain dB]\n");
}

/* Read the sector once at one offset and gain error, and measure it */
static int read_point(sweep_state *state, double ppm, double gain_db, double phase,
                      sweep_point *point)
{
  memset(point, 0, sizeof(*point));
  crz_chan_set(state->chan, "ppm", ppm);
  crz_chan_set(state->chan, "gain_error_db", gain_db);
  state->gain_error_db = gain_db;
  read_sector(state, phase);
  if (read_result(state, point) != 0)
    return -1;
  measure_timing(state, point);
  return 0;
}

static int point_missed(const sweep_point *point)
{
  /* compare so that a jitter that is not a number counts as a miss */
  return !point->good || !point->gain_locked || !point->phase_locked || point->slipped ||
         !(point->jitter_rms < SWEEP_JITTER_TARGET);
}

static void print_point(const char *name, const sweep_point *point)
{
  printf("point %s: gain lock %s (%.1f dB), phase lock %s (%.3f T), jitter %.2f %% T RMS "
         "(mean %.2f %%), drift %.3f T, slip %s, sector %s, result %d, sync A %d B %d, "
         "freq %d, preamble from gate sample %d, clipped %d of %d in the first window, %d in the "
         "preamble\n",
         name, point->gain_locked ? "yes" : "NO", point->lock_gain_error,
         point->phase_locked ? "yes" : "NO", point->lock_phase_error,
         100.0 * point->jitter_rms, 100.0 * point->jitter_mean, point->drift,
         point->slipped ? "YES" : "no", point->good ? "good" : "FAILED", point->result,
         point->sync_a, point->sync_b, point->freq, point->preamble_sample, point->coarse_clipped, COARSE_SAMPLES,
         point->preamble_clipped);
}

/* Read one point and print it, or count a failure when the model gives no result */
static int sweep_read(sweep_state *state, const char *name, double ppm, double gain_db,
                      double phase, sweep_point *point, int *failures, double *worst)
{
  if (read_point(state, ppm, gain_db, phase, point) != 0) {
    printf("TEST FAILED: point %s: no model result in %d clocks\n", name, SWEEP_RESULT_CLOCKS);
    (*failures)++;
    return -1;
  }
  if (point->jitter_rms > *worst)
    *worst = point->jitter_rms;
  print_point(name, point);
  return 0;
}

/* Every offset, gain error and initial phase of the full or corner sweep */
static int level_sweep(sweep_state *state, int full, int trace_point, int *failures,
                       double *worst)
{
  static const double full_ppm[] = {-1000.0, -500.0, 0.0, 500.0, 1000.0};
  static const double full_gain[] = {-6.0, 0.0, 6.0};
  static const double full_phase[] = {0.0, 0.25, -0.45};
  static const double corner_ppm[] = {-1000.0, 1000.0};
  static const double corner_gain[] = {-6.0, 6.0};
  static const double corner_phase[] = {0.3};
  const double *ppm_points = full ? full_ppm : corner_ppm;
  const double *gain_points = full ? full_gain : corner_gain;
  const double *phase_points = full ? full_phase : corner_phase;
  int ppm_count = full ? 5 : 2;
  int gain_count = full ? 3 : 2;
  int phase_count = full ? 3 : 1;
  int points = 0;
  int misses = 0;
  int p;
  int g;
  int o;

  for (p = 0; p < ppm_count; p++) {
    for (g = 0; g < gain_count; g++) {
      for (o = 0; o < phase_count; o++) {
        sweep_point point;
        char name[96];

        snprintf(name, sizeof(name), "%d lanes, %.0f ppm, %.0f dB, initial phase %.2f T",
                 state->lanes, ppm_points[p], gain_points[g], phase_points[o]);
        state->trace = points + *failures == trace_point;

        /* start the corner preambles half a clock early or late, as rd_acq_corners does */
        if (!full)
          state->preamble_at = points % 2 == 0 ? 4 * state->lanes - state->lanes / 2
                                               : 4 * state->lanes + state->lanes / 2 - 1;
        if (sweep_read(state, name, ppm_points[p], gain_points[g], phase_points[o], &point,
                       failures, worst) != 0)
          continue;
        points++;
        misses += point_missed(&point);
        printf("acq row | %d | %.0f | %.0f | %.2f | %s | %s | %.2f | %s\n", state->lanes,
               ppm_points[p], gain_points[g], phase_points[o], point.gain_locked ? "yes" : "no",
               point.phase_locked ? "yes" : "no", 100.0 * point.jitter_rms,
               point.good ? (point.slipped ? "good, slipped" : "good") : "failed");
        fflush(stdout);
      }
    }
  }
  printf("acquisition: %d points, %d missed, worst jitter %.2f %% T RMS\n", points, misses,
         100.0 * *worst);
  return misses;
}

/*
 * Gain steps between two sectors: each point reads the sector twice at the first gain error,
 * so that the loops leave it settled, then once at the second, which is measured. The preamble
 * start steps through every sample of the clock around its nominal place.
 */
static int step_sweep(sweep_state *state, int trace_point, int *failures, double *worst)
{
  static const double step_from[STEP_PAIRS] = {-6.0, -6.0, -6.0, 6.0, 6.0, 6.0};
  static const double step_to[STEP_PAIRS] = {6.0, 3.0, 0.0, -6.0, -3.0, 0.0};
  static const double step_ppm[3] = {-1000.0, 0.0, 1000.0};
  static const double step_phase[3] = {0.0, 0.25, -0.45};
  int per_pair = 3 * state->lanes;
  int points = 0;
  int misses = 0;
  int pair;
  int n;

  for (pair = 0; pair < STEP_PAIRS; pair++) {
    int locked = 0;
    int good = 0;
    int settled = 0;
    long clipped = 0;
    double low = 1e9;
    double high = -1e9;
    double sum = 0.0;

    for (n = 0; n < per_pair; n++) {
      double ppm = step_ppm[n / state->lanes];
      double phase = step_phase[n % 3];
      sweep_point before;
      sweep_point point;
      char name[128];
      int r;

      /* settle at the first gain error, then step */
      snprintf(name, sizeof(name), "%d lanes, %.0f ppm, %+.0f dB after %+.0f dB, initial phase "
               "%.2f T", state->lanes, ppm, step_to[pair], step_from[pair], phase);
      state->preamble_at = 4 * state->lanes - state->lanes / 2 + n % state->lanes;
      r = read_point(state, ppm, step_from[pair], phase, &before);
      if (r == 0)
        r = read_point(state, ppm, step_from[pair], phase, &before);
      state->trace = points + *failures == trace_point;
      if (r == 0)
        r = read_point(state, ppm, step_to[pair], phase, &point);
      state->trace = 0;
      state->preamble_at = -1;
      if (r != 0) {
        printf("TEST FAILED: point %s: no model result in %d clocks\n", name,
               SWEEP_RESULT_CLOCKS);
        (*failures)++;
        continue;
      }
      points++;
      printf("settle row | %d | %+.0f | %.0f | %.2f | %d | %+.1f | %s | %+.3f | %s | %s, result "
             "%d\n",
             state->lanes, step_from[pair], ppm, phase, before.preamble_sample,
             before.lock_gain_error, before.gain_locked ? "yes" : "no", before.lock_phase_error,
             before.phase_locked ? "yes" : "no", before.good ? "good" : "failed", before.result);
      settled += before.gain_locked && before.phase_locked && before.good;
      locked += point.gain_locked && point.phase_locked;
      good += point.good;
      clipped += point.coarse_clipped;
      sum += point.lock_gain_error;
      low = point.lock_gain_error < low ? point.lock_gain_error : low;
      high = point.lock_gain_error > high ? point.lock_gain_error : high;
      if (point.jitter_rms > *worst)
        *worst = point.jitter_rms;
      print_point(name, &point);
      misses += point_missed(&point);
      printf("step row | %d | %+.0f | %+.0f | %.0f | %.2f | %d | %d | %d | %+.1f | %s | %+.3f | "
             "%s | %.2f | %s\n",
             state->lanes, step_from[pair], step_to[pair], ppm, phase, point.preamble_sample,
             point.coarse_clipped,
             point.preamble_clipped, point.lock_gain_error, point.gain_locked ? "yes" : "no",
             point.lock_phase_error, point.phase_locked ? "yes" : "no",
             100.0 * point.jitter_rms,
             point.good ? (point.slipped ? "good, slipped" : "good") : "failed");
      fflush(stdout);
    }
    if (points > 0)
      printf("step pair | %d | %+.0f | %+.0f | %d | %d | %.1f | %+.1f | %+.1f | %+.1f | %d | %d\n",
             state->lanes, step_from[pair], step_to[pair], per_pair, settled,
             (double)clipped / per_pair, sum / per_pair, low, high, locked, good);
  }
  printf("gain steps: %d points, %d missed, worst jitter %.2f %% T RMS\n", points, misses,
         100.0 * *worst);
  return misses;
}

/* Set the defect detection of the filed case: ta_threshold 40, dropout 3 over 24 bits, guard 8 */
static void defect_fields(uint32_t zone[CRZ_ZONE_WORDS], double scale)
{
  uint32_t asperity = (uint32_t)floor(40.0 * scale + 0.5);
  uint32_t dropout = (uint32_t)floor(3.0 * scale + 0.5);

  zone[0] = (zone[0] & 0x0000FFFFu) | (asperity << 16) | (dropout << 24);
  zone[1] = (zone[1] & ~0x1F1Fu) | 24u | (8u << 8);
}

/* Place a dropout, or a flat asperity of 30 codes at gain_default, over 128 sector bits */
static void place_defect(sweep_state *state, int kind, int start)
{
  double gain = pow(10.0, (state->gain_default - CRZ_CHAN_GAIN_NOMINAL) / 200.0);
  double level = ASPERITY_CODES / (state->adc_scale * gain);
  int at = (int)state->track_position + start;

  crz_chan_clear_events(state->chan);
  if (kind == 0)
    crz_chan_add_defect(state->chan, at, DEFECT_BITS, 1.0);
  else if (kind == 1) {
    crz_chan_add_asperity(state->chan, at, level, ASPERITY_DECAY);
    crz_chan_add_asperity(state->chan, at + DEFECT_BITS, -level, ASPERITY_DECAY);
  }
}

/*
 * A 128-bit dropout or asperity from any preamble bit, so the last starts end in mark A or the
 * gap field, with the gate opening 0 to 32 bits before the preamble, at -1000 and +1000 ppm and
 * 0 dB. Each point reads the same sector at a random sampling phase, which depends on its place
 * in the grid alone. A stride above 1 takes every stride-th point of the grid, and part p of
 * parts reads every parts-th of those from the p-th on, so that runs side by side share them out.
 */
static int defect_sweep(sweep_state *state, crz_rng *rng, int stride, int part, int parts,
                        int trace_point, int *failures, double *worst)
{
  static const double defect_ppm[2] = {-1000.0, 1000.0};
  int points = 0;
  int misses = 0;
  int index = 0;
  int kind;

  /* a covered preamble acquires on the gap field, so lock and drift are taken at its end */
  state->lock_end = CRZ_SYNC_B_OFFSET;
  int start;
  int lead;
  int p;

  for (kind = 0; kind < 2; kind++)
    for (start = 0; start <= DEFECT_LAST_START; start++)
      for (lead = 0; lead <= DEFECT_LAST_LEAD; lead++)
        for (p = 0; p < 2; p++) {
          sweep_point point;
          char name[128];
          double phase = crz_rng_uniform(rng) - 0.5;

          if (index % stride != 0 || index / stride % parts != part) {
            index++;
            continue;
          }
          index++;
          snprintf(name, sizeof(name), "%d lanes, %s at preamble bit %d, gate %d bits early, "
                   "%.0f ppm, initial phase %.2f T", state->lanes, kind_names[kind], start, lead,
                   defect_ppm[p], phase);

          place_defect(state, kind, start);
          state->trace = points + *failures == trace_point;
          state->preamble_at = lead;
          if (sweep_read(state, name, defect_ppm[p], 0.0, phase, &point, failures, worst) != 0)
            continue;
          points++;
          misses += !point.good || point.slipped || !(point.jitter_rms < SWEEP_JITTER_TARGET);
          printf("defect row | %d | %s | %d | %d | %.0f | %.2f | %s | %s | %.2f | %.3f | %s | %d | "
                 "%s\n",
                 state->lanes, kind_names[kind], start, lead, defect_ppm[p], phase,
                 point.gain_locked ? "yes" : "no", point.phase_locked ? "yes" : "no",
                 100.0 * point.jitter_rms, point.drift, result_name(point.result), point.freq,
                 point.good ? (point.slipped ? "good, slipped" : "good") : "failed");

          /* give the frequency handed over by the fit against the one that cancels the offset */
          if (state->handed_clock < 0)
            printf("handover row | %d | %s | %d | %d | %.0f | %d | none | %d | none\n",
                   state->lanes, kind_names[kind], start, lead, defect_ppm[p], state->first_step,
                   state->gate_freq);
          else
            printf("handover row | %d | %s | %d | %d | %.0f | %d | %d | %d | %.1f\n",
                   state->lanes, kind_names[kind], start, lead, defect_ppm[p], state->first_step,
                   state->handed_clock, state->handed_freq,
                   -state->handed_freq / (state->lanes * 1.048576) - defect_ppm[p]);
          fflush(stdout);
        }
  crz_chan_clear_events(state->chan);
  state->preamble_at = -1;
  state->lock_end = CRZ_PREAMBLE_BITS;
  printf("preamble defects: %d points, %d missed, worst jitter %.2f %% T RMS\n", points, misses,
         100.0 * *worst);
  return misses;
}

/*
 * Put the channel and the zone of one swing case in place: the ideal PR4 channel (channel 0),
 * the Lorentzian with the loaded reference zone (channel 1) or the narrow Lorentzian with its
 * fixed taps (channel 2)
 */
static int swing_channel(sweep_state *state, int channel, int seed)
{
  static const int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  uint32_t zone[CRZ_ZONE_WORDS];
  int delay;

  crz_chan_set(state->chan, "user_density", SWEEP_USER_DENSITY);
  if (channel == 2) {
    delay = crz_model_narrow_channel(state->chan, seed, zone, &state->adc_scale);
  } else if (channel == 0) {
    delay = crz_model_design_zone_pr4(PR4_ADC_SCALE, seed, zone);
    crz_chan_set(state->chan, "shape", CRZ_SHAPE_PR4);
    crz_chan_set(state->chan, "adc_scale", PR4_ADC_SCALE);
    crz_chan_set(state->chan, "noise_rms", PR4_NOISE_CODES / PR4_ADC_SCALE);
    state->adc_scale = PR4_ADC_SCALE;
  } else {
    delay = crz_model_design_zone_loaded(SWEEP_USER_DENSITY, SWEEP_SNR, target, seed, zone);
    crz_chan_set(state->chan, "shape", CRZ_SHAPE_LORENTZIAN);
    crz_chan_set(state->chan, "adc_scale", CRZ_CHAN_ADC_SCALE);
    crz_chan_set(state->chan, "noise_rms", 0.0);
    state->adc_scale = CRZ_CHAN_ADC_SCALE;
  }
  if (delay < 0)
    return -1;
  /*
   * Scale the amplitude thresholds of the loaded zone as its design scales them (70 and 5). At
   * ta_threshold 40 the asperity detector trips in the data field of this channel, and the
   * erased bits fail the sector whatever the acquisition did.
   */
  if (state->defect_zone)
    defect_fields(zone, channel == 1 ? LOADED_THRESHOLD_SCALE : 1.0);
  crz_read_set_zone(state->model, 0, zone, 0);
  crz_read_set_zone(state->model, 1, zone, 0);
  memcpy(state->zone, zone, sizeof(state->zone));
  state->gain_default = (int)(zone[14] & 255);
  printf("swing channel %s: gain_default %d, acq_level %d, acq_ripple %d\n",
         channel_names[channel + 1], state->gain_default, (int)((zone[14] >> 16) & 8191),
         (int)(zone[14] >> 29));
  return 0;
}

/*
 * Sectors at +6 and -6 dB in pairs, the -6 dB sector after an idle gap of SWING_GAP clocks, each
 * with a random sampling phase and the gate 0 to SWING_LEAD_MAX bits before the preamble
 */
static int swing_sweep(sweep_state *state, int seed, int trace_point, int *failures,
                       double *worst)
{
  static const double swing_ppm[2] = {-1000.0, 1000.0};
  static const double swing_gain[2] = {6.0, -6.0};
  crz_rng rng;
  int points = 0;
  int misses = 0;
  int channel;
  int p;
  int n;
  int s;

  crz_rng_seed(&rng, (uint64_t)(uint32_t)seed * 104729u + 7u);
  for (channel = 0; channel < 2; channel++) {
    if (swing_channel(state, channel, seed) != 0) {
      printf("TEST FAILED: zone design failed\n");
      (*failures)++;
      return 0;
    }
    for (p = 0; p < 2; p++) {
      for (n = 0; n < SWING_PAIRS; n++) {
        sweep_point pair[2];
        double phase[2];
        int lead[2];
        long gap[2];
        int r = 0;

        /* read both sectors of the pair, then collect their results */
        crz_chan_set(state->chan, "ppm", swing_ppm[p]);
        for (s = 0; s < 2; s++) {
          memset(&pair[s], 0, sizeof(pair[s]));
          phase[s] = crz_rng_uniform(&rng) - 0.5;
          lead[s] = (int)(crz_rng_next(&rng) % (SWING_LEAD_MAX + 1));
          crz_chan_set(state->chan, "gain_error_db", swing_gain[s]);
          state->gain_error_db = swing_gain[s];
          state->preamble_at = lead[s];
          state->idle_clocks = s == 0 ? IDLE_CLOCKS : SWING_GAP - SWEEP_LEAD_CLOCKS - 7;
          state->trace = points + s + *failures == trace_point;
          read_sector(state, phase[s]);
          gap[s] = state->gap;
          measure_timing(state, &pair[s]);
        }
        state->trace = 0;
        state->idle_clocks = IDLE_CLOCKS;
        state->preamble_at = -1;
        for (s = 0; s < 2 && r == 0; s++)
          r = read_result(state, &pair[s]);

        for (s = 0; s < 2; s++) {
          char name[160];

          snprintf(name, sizeof(name), "%s, %d lanes, %.0f ppm, %+.0f dB, initial phase %.2f T, "
                   "gate %d bits early, gap %ld clocks", channel_names[channel + 1], state->lanes,
                   swing_ppm[p], swing_gain[s], phase[s], lead[s], gap[s]);
          if (r != 0) {
            printf("TEST FAILED: point %s: no model result in %d clocks\n", name,
                   SWEEP_RESULT_CLOCKS);
            (*failures)++;
            continue;
          }
          points++;
          if (pair[s].jitter_rms > *worst)
            *worst = pair[s].jitter_rms;
          print_point(name, &pair[s]);
          misses += point_missed(&pair[s]);
          printf("swing row | %s | %d | %.0f | %+.0f | %.2f | %d | %ld | %+.2f | %s | %+.3f | %s | "
                 "%.2f | %s\n",
                 channel_names[channel + 1], state->lanes, swing_ppm[p], swing_gain[s], phase[s],
                 lead[s], gap[s], pair[s].lock_gain_error, pair[s].gain_locked ? "yes" : "no",
                 pair[s].lock_phase_error, pair[s].phase_locked ? "yes" : "no",
                 100.0 * pair[s].jitter_rms,
                 pair[s].good ? (pair[s].slipped ? "good, slipped" : "good") : "failed");
        }
        fflush(stdout);
      }
    }
  }
  printf("gain swing: %d points, %d missed, worst jitter %.2f %% T RMS\n", points, misses,
         100.0 * *worst);
  return misses;
}

/* Put the reference channel back with the zone of the top-level tests */
static void reference_channel(sweep_state *state)
{
  crz_chan_set(state->chan, "user_density", SWEEP_USER_DENSITY);
  crz_chan_set(state->chan, "shape", CRZ_SHAPE_LORENTZIAN);
  crz_chan_set(state->chan, "adc_scale", CRZ_CHAN_ADC_SCALE);
  crz_chan_set(state->chan, "noise_rms", 0.0);
  state->adc_scale = CRZ_CHAN_ADC_SCALE;
  crz_read_set_zone(state->model, 0, state->reference_zone, 0);
  crz_read_set_zone(state->model, 1, state->reference_zone, 0);
  memcpy(state->zone, state->reference_zone, sizeof(state->zone));
  state->gain_default = (int)(state->reference_zone[14] & 255);
  printf("phase channel reference: gain_default %d, acq_level %d\n", state->gain_default,
         (int)((state->reference_zone[14] >> 16) & 8191));
}

/*
 * Gain corners at fixed sampling phases: +6 and -6 dB at -1000 and +1000 ppm on the reference,
 * PR4, loaded Lorentzian and narrow Lorentzian channels, with the first gate sample at k/8 T
 * from its bit centre (k = -3 to 4, so 0 is the bit centre and 0.5 half a bit away) and the
 * preamble starting on every sample of a clock around its nominal place. The dense set takes
 * 0.40 to 0.50 T and -0.40 to -0.49 T in steps of 0.01 T in place of the eighths.
 */
static int gain_phase_sweep(sweep_state *state, int seed, int dense, int trace_point,
                            int *failures, double *worst)
{
  static const double phase_ppm[2] = {-1000.0, 1000.0};
  static const double phase_gain[2] = {6.0, -6.0};
  double phases[2 * PHASE_STEPS + 8];
  int phase_count = 0;
  int points = 0;
  int misses = 0;
  int channel;
  int g;
  int p;
  int k;
  int n;

  /* list the first-sample phases */
  if (dense) {
    for (k = -49; k <= -40; k++)
      phases[phase_count++] = k / 100.0;
    for (k = 40; k <= 50; k++)
      phases[phase_count++] = k / 100.0;
  } else {
    for (k = -3; k <= 4; k++)
      phases[phase_count++] = (double)k / PHASE_STEPS;
  }

  for (channel = 0; channel < 4; channel++) {
    if (channel == 0)
      reference_channel(state);
    else if (swing_channel(state, channel - 1, seed) != 0) {
      printf("TEST FAILED: zone design failed\n");
      (*failures)++;
      return misses;
    }
    for (g = 0; g < 2; g++)
      for (p = 0; p < 2; p++)
        for (k = 0; k < phase_count; k++)
          for (n = 0; n < state->lanes; n++) {
            double phase = phases[k];
            sweep_point point;
            char name[160];

            snprintf(name, sizeof(name), "%s, %d lanes, %.0f ppm, %+.0f dB, initial phase %.3f T, "
                     "preamble from gate sample %d", channel_names[channel], state->lanes,
                     phase_ppm[p], phase_gain[g], phase, 4 * state->lanes - state->lanes / 2 + n);
            state->preamble_at = 4 * state->lanes - state->lanes / 2 + n;
            state->trace = points + *failures == trace_point;
            state->read_offset -= floor(state->read_offset + 0.5);
            crz_chan_set(state->chan, "read_offset", state->read_offset);
            if (sweep_read(state, name, phase_ppm[p], phase_gain[g], phase, &point, failures,
                           worst) != 0)
              continue;
            points++;
            misses += point_missed(&point);
            printf("phase row | %s | %d | %+.0f | %.0f | %.3f | %d | %+.2f | %s | %+.3f | %s | "
                   "%.2f | %s\n",
                   channel_names[channel], state->lanes, phase_gain[g], phase_ppm[p], phase,
                   point.preamble_sample, point.lock_gain_error,
                   point.gain_locked ? "yes" : "no", point.lock_phase_error,
                   point.phase_locked ? "yes" : "no", 100.0 * point.jitter_rms,
                   point.good ? (point.slipped ? "good, slipped" : "good") : "failed");
            fflush(stdout);
          }
  }
  state->trace = 0;
  state->preamble_at = -1;
  printf("gain phases: %d points, %d missed, worst jitter %.2f %% T RMS\n", points, misses,
         100.0 * *worst);
  return misses;
}

/*
 * Channel of a name, 0 for the reference, 1 for ideal PR4, 2 for the loaded Lorentzian and 3 for
 * the narrow Lorentzian
 */
static int channel_index(const char *name)
{
  if (strcmp(name, "reference") == 0)
    return 0;
  if (strcmp(name, "pr4") == 0)
    return 1;
  if (strcmp(name, "lorentzian") == 0)
    return 2;
  if (strcmp(name, "narrow") == 0)
    return 3;
  return -1;
}

/* Leave the reference channel as main set it up, or put a swing channel in place */
static int select_channel(sweep_state *state, int channel, int seed)
{
  return channel == 0 ? 0 : swing_channel(state, channel - 1, seed);
}

/* Gate clock of the first change in a per-clock trace, or -1 */
static int first_change(const int *trace, int clocks)
{
  int k;

  for (k = 1; k < clocks; k++)
    if (trace[k] != trace[0])
      return k;
  return -1;
}

/* Sector bit of a gate sample, or INT_MIN without a finite instant */
static int sector_bit(const sweep_state *state, int sample)
{
  double instant = sample >= 0 && sample < state->samples ? state->instant[sample] : NAN;

  return isfinite(instant) ? (int)((long)floor(instant) - state->track_position) : INT_MIN;
}

/* Print the timing errors of the samples on sector bits first to last, and their mean */
static void print_bits(const sweep_state *state, const char *what, int first, int last,
                       int list)
{
  double sum = 0.0;
  int count = 0;
  int gate_clock = -1;
  int k;

  printf("%s, sector bits %d to %d:", what, first, last);
  for (k = 0; k < state->samples; k++) {
    int bit = sector_bit(state, k);
    double error;

    if (bit < first || bit > last)
      continue;
    error = crz_chan_timing_error(state->instant[k]);
    if (gate_clock < 0)
      gate_clock = k / state->lanes;
    if (list)
      printf(" %+.3f", error);
    sum += error;
    count++;
  }
  if (count == 0)
    printf(" no samples in the gate\n");
  else
    printf("%s mean %+.3f T from gate clock %d\n", list ? " T," : "", sum / count, gate_clock);
}

/*
 * Trace of the acquisition as the ports show it. The coarse window end a1 is found from the gain
 * step on the samples (a1 + 13 at 8 lanes, a1 + 26 at 4 lanes) and from the first code step of
 * the zero-phase start (on the samples from a1 + 12). A gain load equal to the starting code
 * leaves no gain step, so the phase step is then taken.
 */
static void acquisition_trace(const sweep_state *state, const sweep_point *point, double ppm)
{
  int lanes = state->lanes;
  int window = lanes == 8 ? 4 : 8;
  int gain_delay = lanes == 8 ? 13 : 26;
  int fit_span = lanes == 8 ? 40 : 80;
  int fit_latest = lanes == 8 ? 47 : 95;
  int j_last = lanes == 8 ? 39 : 87;
  int clocks = state->gate_clocks;
  int gain_step = first_change(state->gain, clocks);
  int phase_step = first_change(state->phase_trace, clocks);
  int freq_step = first_change(state->freq_trace, clocks);
  int a1_gain = gain_step >= 0 ? gain_step - gain_delay : -1;
  /* the first phase step is the turn from the coarse sums at 8 lanes, and the first fit target
     at 4 lanes or after a turn of 0 */
  int phase_delay = lanes == 8 ? 8 : 12;
  int a1_phase = phase_step >= 0 ? phase_step + 4 - phase_delay : -1;
  int a1 = -1;
  double track = -ppm * FREQ_PER_PPM * lanes;

  /* locate the coarse window */
  if (gain_step >= 0)
    printf("coarse window: gain step on the samples of gate clock %d (code %d to %d), a1 = %d\n",
           gain_step, state->gain[0], state->gain[gain_step], a1_gain);
  else
    printf("coarse window: no gain step on the samples of the gate\n");
  if (phase_step >= 0)
    printf("coarse window: first phase step on the samples of gate clock %d (code %d to %d), "
           "a1 = %d%s\n", phase_step + 4, state->phase_trace[0], state->phase_trace[phase_step],
           a1_phase, lanes == 8 ? " (4 less when the coarse sums gave no turn)" : "");
  if (a1_gain >= 0 && a1_gain <= j_last)
    a1 = a1_gain;
  else if (a1_phase >= 0 && a1_phase <= j_last)
    a1 = a1_phase;
  if (a1 < 0) {
    printf("coarse window: none found by gate clock %d\n", j_last);
  } else {
    int first = a1 - window + 1 < 0 ? 0 : a1 - window + 1;

    printf("coarse window: a1 = %d from the %s step, gate clocks %d to %d, sector bits %d to "
           "%d\n", a1, a1 == a1_gain ? "gain" : "phase", first, a1,
           sector_bit(state, first * lanes), sector_bit(state, (a1 + 1) * lanes - 1));
  }

  /* gain load against the level of the sector */
  if (gain_step >= 0)
    printf("gain load: code %d on the samples from gate clock %d, %+.1f dB from the sector "
           "level (gain_default %d, gain error %+.1f dB)\n",
           state->gain[gain_step], gain_step,
           0.1 * (state->gain[gain_step] - state->gain_default) + state->gain_error_db,
           state->gain_default, state->gain_error_db);

  /* frequency handed over against the track */
  if (a1 >= 0) {
    int fit_end = a1 + fit_span < fit_latest ? a1 + fit_span : fit_latest;
    int visible = fit_end + 2;

    if (visible < clocks) {
      int handed = state->freq_trace[visible];

      printf("frequency: %d handed over in gate clock %d (fit end %d), %.0f for the track at "
             "%+.0f ppm, %d at the gate end, %.0f ppm from the track and %.0f ppm from the "
             "gate end\n", handed, visible, fit_end, track, ppm, point->freq,
             fabs(handed - track) / (FREQ_PER_PPM * lanes),
             fabs((double)(handed - point->freq)) / (FREQ_PER_PPM * lanes));
    }
  }
  if (freq_step >= 0)
    printf("frequency: first change in gate clock %d, from %d to %d\n", freq_step,
           state->freq_trace[0], state->freq_trace[freq_step]);

  /* sampling phase at the lock samples and over the marks */
  print_bits(state, "lock samples at the preamble end", CRZ_PREAMBLE_BITS - LOCK_SAMPLES,
             CRZ_PREAMBLE_BITS - 1, 1);
  print_bits(state, "lock samples at the gap end", CRZ_SYNC_B_OFFSET - LOCK_SAMPLES,
             CRZ_SYNC_B_OFFSET - 1, 1);
  print_bits(state, "offset over mark A", CRZ_SYNC_A_OFFSET, CRZ_SYNC_A_OFFSET + MARK_BITS - 1,
             0);
  print_bits(state, "offset over mark B", CRZ_SYNC_B_OFFSET, CRZ_SYNC_B_OFFSET + MARK_BITS - 1,
             0);
  printf("lock: gain %+.2f dB, phase %+.3f T at the %s, jitter %.2f %% T RMS, drift %.3f T, "
         "slip %s\n", point->lock_gain_error, point->lock_phase_error,
         state->lock_end == CRZ_PREAMBLE_BITS ? "preamble end" : "gap end",
         100.0 * point->jitter_rms, point->drift, point->slipped ? "YES" : "no");
  printf("result: %s, frame start %d, sync A %d B %d, global_iters %d, local_iters %d, "
         "erased_bits %d, corrected_bits %d, retained %d, data %s\n",
         result_name(point->result), point->frame_start, point->sync_a, point->sync_b,
         point->global_iters, point->local_iters, point->erased_bits, point->corrected_bits,
         point->retained, point->good ? "as written" : "wrong or missing");
}

/*
 * One point, for a filed case: a dropout, an asperity or no defect from sector bit start, the
 * gate lead bits before the preamble, at an offset, gain error and initial phase. A point with a
 * defect is read with the zone and the lock and pass rule of the defect sweep, and one without
 * with those of the gain-phase sweep.
 */
static int point_read(sweep_state *state, int kind, int start, int lead, double ppm,
                      double phase, int channel, double gain_db, int seed, int *failures)
{
  sweep_point point;
  char name[192];
  double worst = 0.0;
  double noise;

  /* put the channel and the defect in place */
  state->defect_zone = kind != 2;
  if (select_channel(state, channel, seed) != 0) {
    printf("TEST FAILED: zone design failed\n");
    (*failures)++;
    return 0;
  }
  noise = crz_chan_sigma_ptr(crz_chan_handle(state->chan)) * state->adc_scale *
          pow(10.0, (state->gain_default - CRZ_CHAN_GAIN_NOMINAL) / 200.0);
  printf("point channel %s: gain_default %d, acq_ripple %d, ADC scale %.1f codes per unit at "
         "code 128, noise %.2f codes RMS at gain_default, ta_threshold %d, dropout_threshold %d\n",
         channel_names[channel], state->gain_default, (int)(state->zone[14] >> 29) & 7,
         state->adc_scale, noise, (int)(state->zone[0] >> 16) & 255, (int)(state->zone[0] >> 24));
  place_defect(state, kind, start);

  /* read it with the per-clock trace */
  snprintf(name, sizeof(name), "%s, %d lanes, %s at sector bit %d, gate %d bits early, "
           "%+.0f ppm, %+.1f dB, initial phase %.3f T", channel_names[channel], state->lanes,
           kind_names[kind], start, lead, ppm, gain_db, phase);
  state->lock_end = kind == 2 ? CRZ_PREAMBLE_BITS : CRZ_SYNC_B_OFFSET;
  state->preamble_at = lead;
  state->trace = 1;
  if (sweep_read(state, name, ppm, gain_db, phase, &point, failures, &worst) != 0)
    return 0;
  acquisition_trace(state, &point, ppm);
  crz_chan_clear_events(state->chan);
  if (kind == 2)
    return point_missed(&point);
  return !point.good || point.slipped || !(point.jitter_rms < SWEEP_JITTER_TARGET);
}

int main(int argc, char **argv)
{
  static sweep_state state;
  uint32_t zone[CRZ_ZONE_WORDS];
  int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  const char *sweep;
  crz_rng rng;
  int seed;
  int misses;
  int failures = 0;
  int trace_point;
  int stride;
  int part;
  int parts;
  int channel = 0;
  int kind = -1;
  double worst = 0.0;
  int n;

  if (argc < 2) {
    usage();
    return 2;
  }
  state.lanes = atoi(argv[1]);
  state.preamble_at = -1;
  state.lock_end = CRZ_PREAMBLE_BITS;
  state.idle_clocks = IDLE_CLOCKS;
  sweep = argc > 2 ? argv[2] : "corners";
  seed = argc > 3 ? atoi(argv[3]) : 1;
  trace_point = argc > 4 ? atoi(argv[4]) : -1;
  stride = argc > 5 ? atoi(argv[5]) : 1;
  part = argc > 6 ? atoi(argv[6]) : 0;
  parts = argc > 7 ? atoi(argv[7]) : 1;
  if (strcmp(sweep, "defect") == 0 && argc > 8)
    channel = channel_index(argv[8]);

  /* a point takes its own arguments after the seed */
  if (strcmp(sweep, "point") == 0) {

    trace_point = -1;
    stride = 1;
    part = 0;
    parts = 1;
    for (n = 0; n < 3 && argc > 4; n++)
      if (strcmp(argv[4], kind_names[n]) == 0)
        kind = n;
    channel = argc > 9 ? channel_index(argv[9]) : -1;
    if (argc < 10 || argc > 11 || kind < 0) {
      usage();
      return 2;
    }
  }
  if ((state.lanes != 8 && state.lanes != 4) || stride < 1 || parts < 1 || part < 0 ||
      part >= parts || channel < 0 ||
      (strcmp(sweep, "full") != 0 && strcmp(sweep, "corners") != 0 &&
       strcmp(sweep, "steps") != 0 && strcmp(sweep, "defect") != 0 &&
       strcmp(sweep, "swing") != 0 && strcmp(sweep, "gain_phase") != 0 &&
       strcmp(sweep, "gain_phase_dense") != 0 && strcmp(sweep, "point") != 0)) {
    usage();
    return 2;
  }
  printf("model acquisition, %d lanes, %s sweep, seed %d\n", state.lanes, sweep, seed);

  /* open the channel and the model with the zone of the top-level tests */
  state.chan = crz_chan_open(SWEEP_TRACK_BITS, state.lanes, seed);
  state.model = crz_read_open(state.lanes);
  if (state.chan < 0 || state.model < 0) {
    printf("TEST FAILED: channel or model did not open\n");
    return 1;
  }
  crz_chan_set(state.chan, "user_density", SWEEP_USER_DENSITY);
  crz_chan_set(state.chan, "snr_db", SWEEP_SNR);
  if (crz_model_design_zone(SWEEP_USER_DENSITY, SWEEP_SNR, target, seed, zone) < 0) {
    printf("TEST FAILED: zone design failed\n");
    return 1;
  }

  /* set the defect detection of the filed case */
  if (strcmp(sweep, "defect") == 0 || (kind >= 0 && kind != 2))
    defect_fields(zone, 1.0);
  crz_read_set_zone(state.model, 0, zone, 0);
  crz_read_set_zone(state.model, 1, zone, 0);
  memcpy(state.reference_zone, zone, sizeof(zone));
  memcpy(state.zone, zone, sizeof(zone));
  state.gain_default = (int)(zone[14] & 255);
  state.adc_scale = CRZ_CHAN_ADC_SCALE;
  state.code_gain = CRZ_CHAN_GAIN_NOMINAL;
  state.pin_gain = CRZ_CHAN_GAIN_NOMINAL;
  for (n = 0; n < 3; n++)
    state.driven_gain[n] = CRZ_CHAN_GAIN_NOMINAL;

  /* reset the model, then write the sector */
  for (n = 0; n < 10; n++)
    crz_read_clock(state.model, 0, 0, 0, 0, 0, 0, state.adc);
  crz_rng_seed(&rng, (uint64_t)(uint32_t)seed * 7919u + 13u);
  write_sector(&state, &rng);

  if (strcmp(sweep, "steps") == 0)
    misses = step_sweep(&state, trace_point, &failures, &worst);
  else if (strcmp(sweep, "defect") == 0) {
    state.defect_zone = 1;
    if (select_channel(&state, channel, seed) != 0) {
      printf("TEST FAILED: zone design failed\n");
      return 1;
    }
    misses = defect_sweep(&state, &rng, stride, part, parts, trace_point, &failures, &worst);
  } else if (strcmp(sweep, "point") == 0)
    misses = point_read(&state, kind, atoi(argv[5]), atoi(argv[6]), atof(argv[7]),
                        atof(argv[8]), channel, argc > 10 ? atof(argv[10]) : 0.0, seed,
                        &failures);
  else if (strcmp(sweep, "swing") == 0)
    misses = swing_sweep(&state, seed, trace_point, &failures, &worst);
  else if (strcmp(sweep, "gain_phase") == 0 || strcmp(sweep, "gain_phase_dense") == 0)
    misses = gain_phase_sweep(&state, seed, strcmp(sweep, "gain_phase_dense") == 0, trace_point,
                              &failures, &worst);
  else
    misses = level_sweep(&state, strcmp(sweep, "full") == 0, trace_point, &failures, &worst);

  if (failures == 0 && misses == 0 && state.early_gates == 0)
    printf("TEST PASSED\n");
  else
    printf("TEST FAILED: %d points missed, %d without a result, %d gates ahead of their codes\n",
           misses, failures, state.early_gates);
  return failures == 0 && misses == 0 && state.early_gates == 0 ? 0 : 1;
}
