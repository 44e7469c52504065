/* Gain settling over back-to-back sectors */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define SETTLE_POSITION 1024
#define SETTLE_PITCH (((CRZ_SECTOR_BITS + 7) / 8) * 8 + 512)
#define SETTLE_TRACK_SECTORS 24
#define SETTLE_TRACK_BITS (SETTLE_POSITION + SETTLE_TRACK_SECTORS * SETTLE_PITCH + 1024)
#define SETTLE_GAP_CLOCKS 48
#define SETTLE_PIN_CLOCKS 2
#define SETTLE_LEAD 4
#define SETTLE_CLOCKS (CRZ_SECTOR_BITS / 4 + 8)
#define SETTLE_FIRST_BIT 8192
#define SETTLE_SPAN_BITS 512
#define SETTLE_LIMIT 3.0

typedef struct {
  int lanes;
  crz_chan *chan;
  crz_live *live;
  crz_live_cfg cfg;
  crz_rng rng;
  uint8_t track[SETTLE_TRACK_SECTORS][CRZ_SECTOR_BITS];
  int pin_gain[SETTLE_PIN_CLOCKS];
  int pin_phase[SETTLE_PIN_CLOCKS];
  long clock;
  int next;

  /* gain code by gate clock, and the gain error term and its dec clock count by dec index */
  double gain[SETTLE_CLOCKS];
  double error[SETTLE_CLOCKS];
  uint8_t error_valid[SETTLE_CLOCKS];
  uint8_t x_before[3];
} settle_state;

/* Gain term of one dec clock, with the decisions of the last lanes of the clock before */
static long gain_term(settle_state *state, const crz_live_lanes *dec)
{
  const int8_t *g = state->cfg.bank[0].target;
  int x[CRZ_MAX_LANES + 2];
  long sum = 0;
  int i;

  x[0] = state->x_before[1];
  x[1] = state->x_before[2];
  for (i = 0; i < state->lanes; i++)
    x[2 + i] = dec->x[i];
  for (i = 0; i < state->lanes; i++) {
    long level = g[0] * (2 * x[2 + i] - 1) + g[1] * (2 * x[1 + i] - 1) + g[2] * (2 * x[i] - 1);

    sum += dec->data[i] * level - 16 * level * level;
  }
  for (i = 0; i < 3; i++)
    state->x_before[i] = dec->x[state->lanes - 3 + i];
  return sum;
}

/* Write a fresh track of random sectors and start reading it */
static void start_track(settle_state *state)
{
  static uint32_t words[CRZ_SECTOR_WORDS];
  static uint8_t precomp[CRZ_SECTOR_BITS];
  static const uint8_t table[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int s;
  int w;

  crz_chan_erase_ptr(state->chan);
  for (s = 0; s < SETTLE_TRACK_SECTORS; s++) {
    for (w = 0; w < CRZ_SECTOR_WORDS; w++)
      words[w] = (uint32_t)(crz_rng_next(&state->rng) >> 32);
    crz_model_write_sector(words, table, 0, state->track[s], precomp);
    crz_chan_write_ptr(state->chan, SETTLE_POSITION + s * SETTLE_PITCH, CRZ_SECTOR_BITS,
                       state->track[s], NULL);
  }
  crz_chan_read_begin_ptr(state->chan, SETTLE_POSITION - SETTLE_LEAD * state->lanes);
  for (s = 0; s < SETTLE_PIN_CLOCKS; s++) {
    state->pin_gain[s] = CRZ_CHAN_GAIN_NOMINAL;
    state->pin_phase[s] = 0;
  }
  state->clock = 0;
}

/* Read the next sector with the loops closed, keeping the codes and the gain terms */
static void read_sector(settle_state *state)
{
  long gate;
  long end;
  long dec_start = -1;
  int i;

  if (state->next == 0)
    start_track(state);
  gate = (long)state->next * SETTLE_PITCH / state->lanes;
  end = gate + (CRZ_SECTOR_BITS + state->lanes - 1) / state->lanes + 4;
  state->next = (state->next + 1) % SETTLE_TRACK_SECTORS;
  memset(state->error_valid, 0, sizeof(state->error_valid));

  for (; state->clock < end + SETTLE_GAP_CLOCKS; state->clock++) {
    crz_live_input in;
    crz_live_output out;
    int8_t adc[CRZ_MAX_LANES];
    long index = state->clock - gate;

    crz_chan_clock_ptr(state->chan, state->pin_gain[SETTLE_PIN_CLOCKS - 1],
                       state->pin_phase[SETTLE_PIN_CLOCKS - 1], NULL, adc);
    for (i = SETTLE_PIN_CLOCKS - 1; i > 0; i--) {
      state->pin_gain[i] = state->pin_gain[i - 1];
      state->pin_phase[i] = state->pin_phase[i - 1];
    }
    memset(&in, 0, sizeof(in));
    in.rst_n = 1;
    in.valid = (uint8_t)(state->clock >= gate && state->clock < end);
    in.tag.start = (uint8_t)(state->clock == gate);
    for (i = 0; i < state->lanes; i++)
      in.adc[i] = adc[i];
    crz_live_step(state->live, &state->cfg, &in, &out);

    if (in.valid && index < SETTLE_CLOCKS)
      state->gain[index] = out.gain_code;
    state->pin_gain[0] = out.gain_code;
    state->pin_phase[0] = out.phase_code;

    /* gain term of the dec clock, kept by its dec index */
    if (!out.dec.valid)
      continue;
    if (out.dec.tag.start) {
      dec_start = state->clock;
      memset(state->x_before, 0, sizeof(state->x_before));
    }
    if (dec_start >= 0 && state->clock - dec_start < SETTLE_CLOCKS) {
      long term = gain_term(state, &out.dec);
      int erased = 0;

      for (i = 0; i < state->lanes; i++)
        erased |= out.dec.erase[i];
      state->error[state->clock - dec_start] = (double)term;
      state->error_valid[state->clock - dec_start] = !erased;
    }
  }
}

int main(int argc, char **argv)
{
  static settle_state state;
  uint32_t words[CRZ_ZONE_WORDS];
  int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  crz_read_zone zone;
  crz_chan_param param;
  double worst = 0.0;
  double sum_step = 0.0;
  double sum_reference = 0.0;
  double sum_left = 0.0;
  int fitted = 0;
  int over = 0;
  int sectors;
  int seed;
  int s;

  if ((argc != 5 && argc != 6) || (atoi(argv[1]) != 8 && atoi(argv[1]) != 4)) {
    fprintf(stderr, "usage: read_gain_settle lanes sectors seed lms(0|1) [acq_level]\n");
    return 2;
  }
  state.lanes = atoi(argv[1]);
  sectors = atoi(argv[2]);
  seed = atoi(argv[3]);

  /* loaded zone, LMS and loops as in lms_long_run */
  crz_rng_seed(&state.rng, (uint64_t)(uint32_t)seed * 7919u + 23u);
  if (crz_model_design_zone_loaded(CRZ_CHAN_DU_REF, 23.0, target, seed, words) < 0) {
    printf("TEST FAILED: zone design failed\n");
    return 1;
  }
  crz_model_zone_unpack(words, 0, &zone);
  state.cfg.bank[0] = zone.live;
  state.cfg.bank[0].lms_shift = 3;
  if (argc > 5)
    state.cfg.bank[0].gain_acq_level = (uint16_t)atoi(argv[5]);
  state.cfg.bank[1] = state.cfg.bank[0];
  state.cfg.eq_adapt = (uint8_t)atoi(argv[4]);
  crz_chan_default(&param);
  param.snr_db = 23.0;
  state.chan = crz_chan_new(&param, SETTLE_TRACK_BITS, state.lanes, (uint64_t)(uint32_t)seed + 17u);
  state.live = crz_live_new(state.lanes);
  printf("gain settle: %d lanes, %d sectors at 23 dB, 0 ppm, LMS %s, gain shifts %d, %d, "
         "acq_level %d\n",
         state.lanes, sectors, state.cfg.eq_adapt ? "on" : "off", zone.live.gain_acq_shift,
         zone.live.gain_trk_shift, state.cfg.bank[0].gain_acq_level);

  for (s = 0; s < sectors; s++) {
    int span = SETTLE_SPAN_BITS / state.lanes;
    int first = SETTLE_FIRST_BIT / state.lanes;
    int clocks = CRZ_SECTOR_BITS / state.lanes;
    int after_load = state.lanes == 8 ? 50 : 95;
    double reference = 0.0;
    double last = 0.0;
    double drift = 0.0;
    double sx = 0.0;
    double sy = 0.0;
    double sxx = 0.0;
    double sxy = 0.0;
    double slope;
    double level;
    double inherited;
    int windows = 0;
    int start;
    int k;

    read_sector(&state);
    inherited = state.gain[0];

    /* 512-bit means of the applied code and of the gain term, from bit 8,192 on */
    for (start = first; start + span <= clocks; start += span) {
      double code = 0.0;
      double term = 0.0;
      int terms = 0;

      for (k = start; k < start + span; k++) {
        code += state.gain[k] / span;
        if (k >= 4 && state.error_valid[k]) {
          term += state.error[k];
          terms++;
        }
      }
      if (start == first)
        reference = code;
      last = code;
      if (fabs(code - reference) > drift)
        drift = fabs(code - reference);
      if (terms == 0)
        continue;

      /* the samples of dec index k carried the code of gate clock k - 4 */
      code = 0.0;
      for (k = start; k < start + span; k++)
        code += state.gain[k - 4] / span;
      sx += code;
      sy += term / terms;
      sxx += code * code;
      sxy += code * term / terms;
      windows++;
    }

    /* the zero-forcing level is where the fitted gain term crosses zero */
    slope = windows > 1 && sxx * windows > sx * sx ? (sxy * windows - sx * sy) /
                                                          (sxx * windows - sx * sx)
                                                    : 0.0;
    level = slope != 0.0 ? (sx - sy / slope) / windows : NAN;
    if (drift > worst)
      worst = drift;
    over += drift > SETTLE_LIMIT;
    if (!isnan(level)) {
      sum_step += state.gain[after_load] - level;
      sum_reference += reference - level;
      sum_left += last - level;
      fitted++;
    }
    printf("settle row | %d | inherited %.0f | acquired %.0f | at bit 8192 %.2f | at the end %.2f | "
           "drift %.2f | zero-forcing %.2f | slope %.0f per code\n",
           s, inherited, state.gain[after_load], reference, last, drift, level, slope);
    fflush(stdout);
  }
  if (fitted == 0)
    fitted = 1;
  printf("gain settle: %d sectors, worst drift %.2f codes, %d over %.0f, mean distance from the "
         "zero-forcing level of the acquired code %+.2f, at bit 8192 %+.2f, at the end %+.2f "
         "codes\n",
         sectors, worst, over, SETTLE_LIMIT, sum_step / fitted, sum_reference / fitted,
         sum_left / fitted);
  crz_live_free(state.live);
  crz_chan_free(state.chan);
  return 0;
}
