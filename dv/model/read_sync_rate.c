/* Sync failure rate of the closed loops */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define SYNC_TRACK_BITS (1 << 16)
#define SYNC_POSITION 4096
#define SYNC_START 10
#define SYNC_USER_DENSITY 2.0
#define SYNC_REFERENCE_SNR 23.0
#define SYNC_READ_BITS 512
#define SYNC_MAX_SHIFT 3

/* clocks of erased track on adc between the sector start and the preamble */
static int gate_lead = 4;

typedef struct {
  crz_fmt_result format;
  int written_frame;
  int mark_shift;
  int data_shift;
  int lost;
  int preamble_errors;
  int field_errors;
  int errors_by_bit[SYNC_READ_BITS];
} sync_result;

/* Code bit errors of bits first to last against the written sector, the read shifted by shift */
static int errors_at(const uint8_t *x, const uint8_t *nrz, int lead_bits, int shift, int first,
                     int last)
{
  int errors = 0;
  int b;

  for (b = first; b <= last; b++) {
    int k = lead_bits + shift + b;
    errors += ((x[k] ^ x[k - 1]) != (nrz[b] ^ nrz[b - 1]));
  }
  return errors;
}

/* Shift of the read against the written bits that leaves the fewest errors over first to last */
static int best_shift(const uint8_t *x, const uint8_t *nrz, int lead_bits, int first, int last)
{
  int best = 0;
  int fewest = last - first + 2;
  int shift;

  for (shift = -SYNC_MAX_SHIFT; shift <= SYNC_MAX_SHIFT; shift++) {
    int errors = errors_at(x, nrz, lead_bits, shift, first, last);
    if (errors < fewest || (errors == fewest && abs(shift) < abs(best))) {
      fewest = errors;
      best = shift;
    }
  }
  return best;
}

/* One cold-started sector: write it, read its first bits with the loops closed and frame it */
static int read_sector(int lanes, double snr, const crz_read_zone *zone, uint64_t seed,
                       sync_result *result)
{
  static uint8_t nrz[CRZ_SECTOR_BITS];
  static uint8_t precomp[CRZ_SECTOR_BITS];
  static const uint8_t table[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static uint32_t words[CRZ_SECTOR_WORDS];
  int lead_bits = gate_lead * lanes;
  int wanted = lead_bits + SYNC_READ_BITS + SYNC_MAX_SHIFT;
  long preamble_sample = (long)(SYNC_START + gate_lead - 2) * lanes;
  uint8_t x[CRZ_FORMAT_MAX_BITS];
  uint8_t erase[CRZ_FORMAT_MAX_BITS];
  uint8_t restart[CRZ_FORMAT_MAX_BITS];
  int8_t pipe[2][CRZ_MAX_LANES];
  crz_chan_param param;
  crz_live_cfg cfg;
  crz_chan *chan;
  crz_live *live;
  crz_rng rng;
  double tau0;
  int count = 0;
  int started = 0;
  long clock;
  int b;
  int i;

  /* draw the data and the start offset, then write the sector */
  crz_rng_seed(&rng, seed);
  for (i = 0; i < CRZ_SECTOR_WORDS; i++)
    words[i] = (uint32_t)(crz_rng_next(&rng) >> 32);
  tau0 = crz_rng_uniform(&rng) - 0.5;
  crz_model_write_sector(words, table, 0, nrz, precomp);

  crz_chan_default(&param);
  param.user_density = SYNC_USER_DENSITY;
  param.snr_db = snr;
  param.read_offset = tau0;
  chan = crz_chan_new(&param, SYNC_TRACK_BITS, lanes, seed);
  live = crz_live_new(lanes);
  if (chan == NULL || live == NULL) {
    crz_chan_free(chan);
    crz_live_free(live);
    return -1;
  }
  crz_chan_write_ptr(chan, SYNC_POSITION, CRZ_SECTOR_BITS, nrz, NULL);
  crz_chan_read_begin_ptr(chan, SYNC_POSITION - preamble_sample);
  memset(&cfg, 0, sizeof(cfg));
  cfg.bank[0] = zone->live;
  cfg.bank[1] = zone->live;
  memset(pipe, 0, sizeof(pipe));

  /* clock the model and the AFE until the search span has been decided */
  for (clock = 0; count < wanted && clock < SYNC_START + 4 * SYNC_READ_BITS; clock++) {
    crz_live_input in;
    crz_live_output out;
    int8_t adc[CRZ_MAX_LANES];
    long gate = clock - SYNC_START;

    memset(&in, 0, sizeof(in));
    in.rst_n = clock >= 3;
    in.valid = gate >= 0;
    in.tag.start = gate == 0;
    for (i = 0; i < lanes; i++)
      in.adc[i] = in.valid ? pipe[0][i] : 0;
    crz_live_step(live, &cfg, &in, &out);

    crz_chan_clock_ptr(chan, out.gain_code, out.phase_code, NULL, adc);
    memcpy(pipe[0], pipe[1], sizeof(pipe[0]));
    memcpy(pipe[1], adc, sizeof(pipe[1]));

    /* collect the decisions from the clock that carries the start */
    started |= out.dec.valid && out.dec.tag.start;
    if (started && out.dec.valid)
      for (i = 0; i < lanes && count < CRZ_FORMAT_MAX_BITS; i++) {
        x[count] = out.dec.x[i];
        erase[count] = out.dec.erase[i];
        restart[count] = (uint8_t)(i == 0 && out.dec.restart);
        count++;
      }
  }
  crz_chan_free(chan);
  crz_live_free(live);
  if (count < wanted)
    return -1;

  /*
   * Find where the written bits lie in the decisions. A start phase near half a bit can lock
   * the loop on either neighbour, and the marks then sit one bit off in the decisions, so the
   * written frame is placed by the data bits after the marks.
   */
  memset(result, 0, sizeof(*result));
  result->mark_shift = best_shift(x, nrz, lead_bits, CRZ_SYNC_A_OFFSET, CRZ_DATA_OFFSET - 1);
  result->data_shift = best_shift(x, nrz, lead_bits, CRZ_DATA_OFFSET,
                                  SYNC_READ_BITS - SYNC_MAX_SHIFT - 1);

  /* frame the bits as the format unit does, with no forced frame */
  crz_model_format_sector(x, erase, restart, count, &zone->fmt, 0, &result->format);
  result->written_frame = lead_bits + result->data_shift + CRZ_FRAME_OFFSET;
  result->lost = result->format.frame_start != result->written_frame;

  /* code bit errors against the written sector, by field and by bit */
  for (b = 1; b < SYNC_READ_BITS - SYNC_MAX_SHIFT; b++) {
    int k = lead_bits + (b < CRZ_DATA_OFFSET ? result->mark_shift : result->data_shift) + b;
    int read_bit = x[k] ^ x[k - 1];
    int written_bit = nrz[b] ^ nrz[b - 1];

    if (read_bit == written_bit)
      continue;
    if (b < CRZ_PREAMBLE_BITS)
      result->preamble_errors++;
    else if (b < CRZ_DATA_OFFSET)
      result->field_errors++;
    result->errors_by_bit[b]++;
  }
  return 0;
}

int main(int argc, char **argv)
{
  int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  uint32_t zone_words[CRZ_ZONE_WORDS];
  long errors[SYNC_READ_BITS] = {0};
  crz_read_zone zone;
  int lanes;
  double snr;
  long first;
  long count;
  int seed;
  long lost = 0;
  long field_errors = 0;
  long n;
  int i;

  if (argc != 6 && argc != 7) {
    fprintf(stderr, "usage: read_sync_rate lanes snr_db first_sector sectors seed [gate lead clocks]\n");
    return 2;
  }
  lanes = atoi(argv[1]);
  snr = atof(argv[2]);
  first = atol(argv[3]);
  count = atol(argv[4]);
  seed = atoi(argv[5]);
  gate_lead = argc > 6 ? atoi(argv[6]) : gate_lead;
  if ((lanes != 8 && lanes != 4) || count <= 0 || first < 0 || gate_lead < 0 || snr <= 0.0) {
    fprintf(stderr, "usage: read_sync_rate lanes snr_db first_sector sectors seed [gate lead clocks]\n");
    return 2;
  }

  /* zone of the top-level tests, designed at the reference SNR */
  if (crz_model_design_zone(SYNC_USER_DENSITY, SYNC_REFERENCE_SNR, target, seed, zone_words) < 0) {
    printf("TEST FAILED: zone design failed\n");
    return 1;
  }
  crz_model_zone_unpack(zone_words, 0, &zone);

  for (n = first; n < first + count; n++) {
    uint64_t sector_seed = ((uint64_t)(uint32_t)seed << 32) ^ (uint64_t)(n * 2654435761UL) ^
                           (uint64_t)(lanes * 1000003L) ^ (uint64_t)(long)(snr * 7919.0);
    sync_result r;

    if (read_sector(lanes, snr, &zone, sector_seed, &r) != 0) {
      printf("TEST FAILED: sector %ld did not run\n", n);
      return 1;
    }
    lost += r.lost;
    field_errors += r.field_errors;
    for (i = 0; i < SYNC_READ_BITS; i++)
      errors[i] += r.errors_by_bit[i];
    printf("sync row | %d | %.1f | %ld | %s | %d | %d | %d | %d | %+d | %+d | %d | %d\n", lanes,
           snr, n,
           r.lost ? "LOST" : "framed",
           r.format.preamble < 0 ? -1 : r.format.preamble - gate_lead * lanes,
           r.format.sync_a < 0 ? -1 : r.format.sync_a - gate_lead * lanes,
           r.format.sync_b < 0 ? -1 : r.format.sync_b - gate_lead * lanes,
           r.format.frame_start < 0 ? -1 : r.format.frame_start - gate_lead * lanes,
           r.mark_shift, r.data_shift, r.preamble_errors, r.field_errors);
    fflush(stdout);
  }

  /* code bit errors of the slice by sector bit */
  printf("sync errors | %d | %.1f | %d |", lanes, snr, SYNC_READ_BITS - SYNC_MAX_SHIFT);
  for (i = 0; i < SYNC_READ_BITS - SYNC_MAX_SHIFT; i++)
    printf(" %ld", errors[i]);
  printf("\n");
  printf("sync: %d lanes, %.1f dB, sectors %ld to %ld: %ld lost to framing, %ld code bit errors "
         "from mark A to the data\n",
         lanes, snr, first, first + count - 1, lost, field_errors);
  return 0;
}
