/* Timing jitter over the longest k run */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define RUN_TRACK_BITS (1 << 16)
#define RUN_POSITION 4096
#define RUN_START 10
#define RUN_LEAD 4
#define RUN_USER_DENSITY 2.0
#define RUN_GAIN_ERROR_DB (-3.0)
#define RUN_BLOCK CRZ_BLOCK_BITS
#define RUN_BLOCKS CRZ_BLOCKS
#define RUN_SAMPLES ((CRZ_SECTOR_BITS / 4 + 64) * 4)

typedef struct {
  int lanes;
  double ppm;
  double snr;
  int k_run;
  int kp;
  int ki;
  int gain_shift;
  uint64_t seed;
} run_setup;

typedef struct {
  double mean;
  double jitter;
  double periodic;
  double slow;
  double fast;
  double slope;
  double detector_noise;
  double bias;
  double transitions;
  double run_share;
  double run_error;
  double freq_error;
  double active;
  double early;
  double late;
} run_figures;

static int trace_blocks;

static uint32_t best_word;
static int best_zeros = -1;

/* Pick the user word whose codeword has the most leading and trailing zeros */
static void pick_word(void)
{
  uint32_t w;

  for (w = 0; w < 65536; w++) {
    uint32_t code = crz_wr_mod_encode(w);
    int lead = 0;
    int trail = 0;

    while (lead < CRZ_MOD_OUT_W && !((code >> (CRZ_MOD_OUT_W - 1 - lead)) & 1u))
      lead++;
    while (trail < CRZ_MOD_OUT_W && !((code >> trail) & 1u))
      trail++;
    if (lead + trail > best_zeros) {
      best_zeros = lead + trail;
      best_word = w;
    }
  }
}

/* Words of the sector: the picked word in every 16-bit slot, or random words */
static void sector_words(const run_setup *setup, crz_rng *rng, uint32_t *words)
{
  uint32_t half = 0;
  int i;

  for (i = 0; i < 16; i++)
    half |= ((best_word >> (15 - i)) & 1u) << i;
  for (i = 0; i < CRZ_SECTOR_WORDS; i++)
    words[i] = setup->k_run ? (half << 16) | half : (uint32_t)(crz_rng_next(rng) >> 32);
}

/* Level of the target at bit k from the decisions */
static long target_level(const crz_live_bank *bank, const uint8_t *x, long k)
{
  int a0 = 2 * x[k] - 1;
  int a1 = 2 * x[k - 1] - 1;
  int a2 = 2 * x[k - 2] - 1;

  return bank->target[0] * a0 + bank->target[1] * a1 + bank->target[2] * a2;
}

/* Read one cold-started sector and measure its data field */
static int read_sector(const run_setup *setup, const crz_live_bank *zone_bank, run_figures *fig)
{
  static uint8_t nrz[CRZ_SECTOR_BITS];
  static uint8_t precomp[CRZ_SECTOR_BITS];
  static const uint8_t table[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static uint32_t words[CRZ_SECTOR_WORDS];
  static double instant[RUN_SAMPLES];
  static double error[RUN_SAMPLES];
  static uint8_t x[RUN_SAMPLES];
  static int16_t y[RUN_SAMPLES];
  static uint8_t have_dec[RUN_SAMPLES];
  static double profile[RUN_BLOCK];
  static long profile_count[RUN_BLOCK];
  static double block_mean[RUN_BLOCKS + 2];
  static long block_count[RUN_BLOCKS + 2];
  int lanes = setup->lanes;
  int gate_clocks = (CRZ_SECTOR_BITS + lanes - 1) / lanes + RUN_LEAD + 40;
  crz_closed_read read = {.lanes = lanes, .start = RUN_START, .valid_clocks = gate_clocks - 40,
                          .instant = instant, .capacity = RUN_SAMPLES};
  crz_live_bank bank = *zone_bank;
  crz_chan_param param;
  crz_live_cfg cfg;
  crz_rng rng;
  double tau0;
  double sum = 0.0;
  double square = 0.0;
  double sx = 0.0;
  double sxy = 0.0;
  double sxx = 0.0;
  double sy = 0.0;
  double syy = 0.0;
  double run_sum = 0.0;
  long run_count = 0;
  long count = 0;
  long pairs = 0;
  long changes = 0;
  long active = 0;
  long dec_start = -1;
  long clock;
  long k;
  int i;

  /* draw the data and the start offset, then write the sector */
  crz_rng_seed(&rng, setup->seed);
  sector_words(setup, &rng, words);
  tau0 = crz_rng_uniform(&rng) - 0.5;
  crz_model_write_sector(words, table, 0, nrz, precomp);

  crz_chan_default(&param);
  param.user_density = RUN_USER_DENSITY;
  param.snr_db = setup->snr;
  param.ppm = setup->ppm;
  param.gain_error_db = RUN_GAIN_ERROR_DB;
  if (crz_closed_open(&read, &param, RUN_TRACK_BITS, setup->seed, RUN_POSITION, nrz, RUN_LEAD,
                      tau0) != 0)
    return -1;

  /* set the loop shifts of the run */
  bank.kp_acq_shift = bank.kp_trk_shift = (uint8_t)setup->kp;
  bank.ki_acq_shift = bank.ki_trk_shift = (uint8_t)setup->ki;
  if (setup->gain_shift >= 0)
    bank.gain_acq_shift = bank.gain_trk_shift = (uint8_t)setup->gain_shift;
  memset(&cfg, 0, sizeof(cfg));
  cfg.bank[0] = bank;
  cfg.bank[1] = bank;
  memset(have_dec, 0, sizeof(have_dec));

  /* clock the model and the AFE, keeping instants by adc sample and decisions by dec sample */
  for (clock = 0; clock < RUN_START + gate_clocks; clock++) {
    crz_live_output out;
    long gate = clock - RUN_START;

    crz_closed_clock(&read, &cfg, clock, &out);
    if (out.dec.valid && out.dec.tag.start)
      dec_start = clock;

    /* frequency left when the data field reaches adc */
    if (gate == RUN_LEAD + (CRZ_DATA_OFFSET + lanes - 1) / lanes)
      fig->freq_error = (out.freq + setup->ppm * 1e-6 * lanes * 1048576.0) /
                        (1e-6 * lanes * 1048576.0);
    if (out.dec.valid && dec_start >= 0 && (clock - dec_start + 1) * lanes <= RUN_SAMPLES) {
      for (i = 0; i < lanes; i++) {
        k = (clock - dec_start) * lanes + i;
        x[k] = out.dec.x[i];
        y[k] = out.dec.data[i];
        have_dec[k] = 1;
      }
    }
  }
  crz_closed_close(&read);

  /* mean and jitter over the data field */
  memset(profile, 0, sizeof(profile));
  memset(profile_count, 0, sizeof(profile_count));
  memset(block_mean, 0, sizeof(block_mean));
  memset(block_count, 0, sizeof(block_count));
  for (k = 0; k < RUN_SAMPLES; k++) {
    long offset = (long)floor(instant[k]) - RUN_POSITION - CRZ_DATA_OFFSET;

    error[k] = NAN;
    if (instant[k] == 0.0 || isnan(instant[k]) || offset < 0 || offset >= CRZ_DATA_BITS)
      continue;
    error[k] = crz_chan_timing_error(instant[k]);
    sum += error[k];
    square += error[k] * error[k];
    count++;
    if (offset < RUN_BLOCK * RUN_BLOCKS) {
      profile[offset % RUN_BLOCK] += error[k];
      profile_count[offset % RUN_BLOCK]++;
    }
    block_mean[offset / RUN_BLOCK] += error[k];
    block_count[offset / RUN_BLOCK]++;
  }
  if (count < CRZ_DATA_BITS / 2)
    return -1;
  fig->mean = sum / count;
  fig->jitter = sqrt(fmax(square / count - fig->mean * fig->mean, 0.0));

  /* share of the jitter that repeats with the block, and that moves from block to block */
  sum = square = 0.0;
  for (i = 0; i < RUN_BLOCK; i++) {
    double p = profile_count[i] ? profile[i] / profile_count[i] - fig->mean : 0.0;
    square += p * p;
  }
  fig->periodic = sqrt(square / RUN_BLOCK);
  sum = square = 0.0;
  count = 0;
  for (i = 0; i < RUN_BLOCKS; i++) {
    double b;

    if (block_count[i] == 0)
      continue;
    b = block_mean[i] / block_count[i] - fig->mean;
    square += b * b;
    count++;
  }
  fig->slow = count ? sqrt(square / count) : 0.0;

  /* block means of the first and last quarter of the data field */
  fig->early = fig->late = 0.0;
  for (i = 0; i < RUN_BLOCKS; i++) {
    double b = block_count[i] ? block_mean[i] / block_count[i] - fig->mean : 0.0;

    if (i < RUN_BLOCKS / 4)
      fig->early += b * b / (RUN_BLOCKS / 4);
    if (i >= RUN_BLOCKS - RUN_BLOCKS / 4)
      fig->late += b * b / (RUN_BLOCKS / 4);
    if (trace_blocks)
      printf("block %d: %+.2f %% T\n", i, 100 * b);
  }
  fig->early = sqrt(fig->early);
  fig->late = sqrt(fig->late);
  fig->fast = sqrt(fmax(fig->jitter * fig->jitter - fig->periodic * fig->periodic -
                            fig->slow * fig->slow,
                        0.0));

  /* detector term of each data bit against the true offset of its two samples */
  for (k = 3; k < RUN_SAMPLES; k++) {
    double offset_true;
    long term;

    if (!have_dec[k] || !have_dec[k - 3] || isnan(error[k]) || isnan(error[k - 1]))
      continue;
    term = y[k - 1] * target_level(&bank, x, k) - y[k] * target_level(&bank, x, k - 1);
    offset_true = 0.5 * (error[k] + error[k - 1]);
    sx += offset_true;
    sxy += offset_true * term;
    sxx += offset_true * offset_true;
    sy += term;
    syy += (double)term * term;
    pairs++;
    changes += x[k] != x[k - 1];
    active += target_level(&bank, x, k) != 0 || target_level(&bank, x, k - 1) != 0;

    /* terms of the bits inside a run of at least 8 equal NRZ bits */
    if (k >= 8) {
      int j;
      int flat = 1;

      for (j = 1; j < 8; j++)
        flat &= x[k - j] == x[k];
      if (flat) {
        run_sum += offset_true;
        run_count++;
      }
    }
  }
  fig->transitions = pairs ? (double)changes / pairs : 0.0;
  fig->bias = pairs ? sy / pairs : 0.0;
  if (pairs > 1 && sxx * pairs > sx * sx)
    fig->slope = (sxy * pairs - sx * sy) / (sxx * pairs - sx * sx);
  fig->detector_noise = pairs ? sqrt(fmax(syy / pairs - fig->bias * fig->bias, 0.0)) : 0.0;
  fig->run_share = pairs ? (double)run_count / pairs : 0.0;
  fig->run_error = run_count ? run_sum / run_count : 0.0;
  fig->active = pairs ? (double)active / pairs : 0.0;
  return 0;
}

static void usage(void)
{
  fprintf(stderr, "usage: read_k_run lanes ppm data(k|random) snr kp ki sectors seed "
                  "[gain shift]\n");
}

int main(int argc, char **argv)
{
  int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  uint32_t zone_words[CRZ_ZONE_WORDS];
  crz_read_zone zone;
  run_setup setup;
  run_figures total;
  long sectors;
  double worst = 0.0;
  long n;

  if (argc != 9 && argc != 10) {
    usage();
    return 2;
  }
  memset(&setup, 0, sizeof(setup));
  setup.lanes = atoi(argv[1]);
  setup.ppm = atof(argv[2]);
  setup.k_run = strcmp(argv[3], "k") == 0;
  setup.snr = atof(argv[4]);
  setup.kp = atoi(argv[5]);
  setup.ki = atoi(argv[6]);
  sectors = atol(argv[7]);
  setup.gain_shift = argc > 9 ? atoi(argv[9]) : -1;
  trace_blocks = getenv("K_RUN_TRACE") != NULL;
  if ((setup.lanes != 8 && setup.lanes != 4) || sectors <= 0 ||
      (!setup.k_run && strcmp(argv[3], "random") != 0)) {
    usage();
    return 2;
  }

  /* zone of the top-level tests, and the word of the k run */
  if (crz_model_design_zone(RUN_USER_DENSITY, setup.snr >= CRZ_CHAN_SNR_OFF ? 23.0 : setup.snr,
                            target, atoi(argv[8]), zone_words) < 0) {
    printf("TEST FAILED: zone design failed\n");
    return 1;
  }
  crz_model_zone_unpack(zone_words, 0, &zone);
  pick_word();
  printf("k run: %d lanes, %+.0f ppm, %s data, SNR %.0f dB, shifts %d, %d, user word %04x, "
         "%d zeros across a boundary\n",
         setup.lanes, setup.ppm, setup.k_run ? "k-run" : "random", setup.snr, setup.kp, setup.ki,
         (unsigned)best_word, best_zeros);

  /* read every sector and print its figures, then the means */
  memset(&total, 0, sizeof(total));
  for (n = 0; n < sectors; n++) {
    run_figures fig;

    memset(&fig, 0, sizeof(fig));
    setup.seed = ((uint64_t)(uint32_t)atoi(argv[8]) << 32) ^ (uint64_t)(n * 2654435761UL) ^
                 (uint64_t)(setup.lanes * 1000003L) ^ (uint64_t)(long)(setup.ppm + 100000.0);
    if (read_sector(&setup, &zone.live, &fig) != 0) {
      printf("TEST FAILED: sector %ld did not run\n", n);
      return 1;
    }
    printf("k run row | %ld | mean %+.2f | jitter %.2f | periodic %.2f | slow %.2f | fast %.2f | "
           "slope %.0f | bias %+.1f | noise %.0f | transitions %.3f | in runs %.3f, %+.2f | freq %+.0f ppm | quarters %.2f, %.2f | active %.3f\n",
           n, 100 * fig.mean, 100 * fig.jitter, 100 * fig.periodic, 100 * fig.slow,
           100 * fig.fast, fig.slope, fig.bias, fig.detector_noise, fig.transitions,
           fig.run_share, 100 * fig.run_error, fig.freq_error, 100 * fig.early, 100 * fig.late, fig.active);
    fflush(stdout);
    total.mean += fig.mean / sectors;
    total.jitter += fig.jitter * fig.jitter / sectors;
    total.periodic += fig.periodic * fig.periodic / sectors;
    total.slow += fig.slow * fig.slow / sectors;
    total.fast += fig.fast * fig.fast / sectors;
    total.slope += fig.slope / sectors;
    total.bias += fig.bias / sectors;
    total.transitions += fig.transitions / sectors;
    if (fig.jitter > worst)
      worst = fig.jitter;
  }
  printf("k run: %ld sectors, mean %+.2f %% T, jitter %.2f %% T RMS (worst %.2f), periodic %.2f, "
         "slow %.2f, fast %.2f, detector slope %.0f per T and bit, bias %+.2f, transitions "
         "%.3f\n",
         sectors, 100 * total.mean, 100 * sqrt(total.jitter), 100 * worst,
         100 * sqrt(total.periodic), 100 * sqrt(total.slow), 100 * sqrt(total.fast), total.slope,
         total.bias, total.transitions);
  return 0;
}
