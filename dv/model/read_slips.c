/* Cycle slips of the closed loops */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define SLIP_TRACK_BITS (1 << 16)
#define SLIP_POSITION 4096
#define SLIP_START 10
#define SLIP_USER_DENSITY 2.0
#define SLIP_SNR 23.0
#define SLIP_LIMIT 0.5
#define SLIP_LOCK_SAMPLES 8
#define SLIP_LOCK_PHASE 0.125

/* clocks of erased track on adc between the sector start and the preamble */
static int gate_lead = 4;

typedef struct {
  int slipped;
  long slip_bit;
  double worst_drift;
  double lock_error;
} slip_result;

/* One cold-started sector: write it, read it with the loops closed and follow every sample */
static int read_sector(int lanes, double ppm, const crz_live_bank *bank, uint64_t seed,
                       slip_result *result)
{
  static uint8_t nrz[CRZ_SECTOR_BITS];
  static uint8_t precomp[CRZ_SECTOR_BITS];
  static const uint8_t table[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static uint32_t words[CRZ_SECTOR_WORDS];
  static double instant[(CRZ_SECTOR_BITS / 4 + 64) * 4];
  int gate_clocks = (CRZ_SECTOR_BITS + lanes - 1) / lanes + gate_lead + 4;
  long reference = (long)gate_lead * lanes + CRZ_PREAMBLE_BITS - 1;
  crz_closed_read read = {.lanes = lanes, .start = SLIP_START, .valid_clocks = gate_clocks,
                          .instant = instant, .capacity = (long)gate_clocks * lanes};
  crz_chan_param param;
  crz_live_cfg cfg;
  crz_rng rng;
  double tau0;
  long samples;
  long clock;
  long k;
  int i;

  /* draw the data and the start offset, then write the sector */
  crz_rng_seed(&rng, seed);
  for (i = 0; i < CRZ_SECTOR_WORDS; i++)
    words[i] = (uint32_t)(crz_rng_next(&rng) >> 32);
  tau0 = crz_rng_uniform(&rng) - 0.5;
  crz_model_write_sector(words, table, 0, nrz, precomp);

  crz_chan_default(&param);
  param.user_density = SLIP_USER_DENSITY;
  param.snr_db = SLIP_SNR;
  param.ppm = ppm;
  if (crz_closed_open(&read, &param, SLIP_TRACK_BITS, seed, SLIP_POSITION, nrz, gate_lead,
                      tau0) != 0)
    return -1;
  memset(&cfg, 0, sizeof(cfg));
  cfg.bank[0] = *bank;
  cfg.bank[1] = *bank;

  /* clock the model and the AFE over the sector */
  for (clock = 0; clock < SLIP_START + gate_clocks; clock++) {
    crz_live_output out;

    crz_closed_clock(&read, &cfg, clock, &out);
  }
  samples = read.samples;
  crz_closed_close(&read);

  /* lock at the end of the preamble */
  memset(result, 0, sizeof(*result));
  result->slip_bit = -1;
  for (k = reference - SLIP_LOCK_SAMPLES + 1; k <= reference; k++) {
    double error = crz_chan_timing_error(instant[k]);
    if (fabs(error) > fabs(result->lock_error))
      result->lock_error = error;
  }

  /* unwrapped drift of every later sample from the last preamble sample */
  for (k = reference; k < samples; k++) {
    double drift = (instant[k] - instant[reference]) - (double)(k - reference);

    if (fabs(drift) > fabs(result->worst_drift))
      result->worst_drift = drift;
    if (fabs(drift) > SLIP_LIMIT && !result->slipped) {
      result->slipped = 1;
      result->slip_bit = k - (long)gate_lead * lanes;
    }
  }
  return 0;
}

int main(int argc, char **argv)
{
  int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  uint32_t zone_words[CRZ_ZONE_WORDS];
  crz_read_zone zone;
  int lanes;
  double ppm;
  long first;
  long count;
  int seed;
  long slips = 0;
  long unlocked = 0;
  double worst = 0.0;
  long n;

  if (argc != 6 && argc != 7) {
    fprintf(stderr, "usage: read_slips lanes ppm first_sector sectors seed [gate lead clocks]\n");
    return 2;
  }
  lanes = atoi(argv[1]);
  ppm = atof(argv[2]);
  first = atol(argv[3]);
  count = atol(argv[4]);
  seed = atoi(argv[5]);
  gate_lead = argc > 6 ? atoi(argv[6]) : gate_lead;
  if ((lanes != 8 && lanes != 4) || count <= 0 || first < 0 || gate_lead < 0) {
    fprintf(stderr, "usage: read_slips lanes ppm first_sector sectors seed [gate lead clocks]\n");
    return 2;
  }

  /* zone of the top-level tests at the reference density and SNR */
  if (crz_model_design_zone(SLIP_USER_DENSITY, SLIP_SNR, target, seed, zone_words) < 0) {
    printf("TEST FAILED: zone design failed\n");
    return 1;
  }
  crz_model_zone_unpack(zone_words, 0, &zone);

  for (n = first; n < first + count; n++) {
    uint64_t sector_seed = ((uint64_t)(uint32_t)seed << 32) ^ (uint64_t)(n * 2654435761UL) ^
                           (uint64_t)(lanes * 1000003L) ^ (uint64_t)(long)(ppm + 100000.0);
    slip_result r;

    if (read_sector(lanes, ppm, &zone.live, sector_seed, &r) != 0) {
      printf("TEST FAILED: sector %ld did not run\n", n);
      return 1;
    }
    slips += r.slipped;
    unlocked += fabs(r.lock_error) > SLIP_LOCK_PHASE;
    if (fabs(r.worst_drift) > fabs(worst))
      worst = r.worst_drift;
    printf("slip row | %d | %+.0f | %ld | %s | %ld | %+.3f | %+.3f\n", lanes, ppm, n,
           r.slipped ? "YES" : "no", r.slip_bit, r.worst_drift, r.lock_error);
    fflush(stdout);
  }
  printf("slips: %d lanes, %+.0f ppm, sectors %ld to %ld: %ld slipped, %ld unlocked at the end "
         "of the preamble, worst drift %+.3f T\n",
         lanes, ppm, first, first + count - 1, slips, unlocked, worst);
  return 0;
}
