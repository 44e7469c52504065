/* Noise-free phase sweep of the preamble estimator */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define PHASE_PI 3.14159265358979323846
#define PHASE_TRACK_BITS 4096
#define PHASE_POSITION 1024
#define PHASE_WINDOW_START 32
#define PHASE_GROUPS 8
#define PHASE_WINDOW_SAMPLES (4 * PHASE_GROUPS)
#define PHASE_UNITS (1L << 20)
#define PHASE_POINTS 256
#define PHASE_GAIN_ZONE 177
#define PHASE_CODE_T (1.0 / 128.0)

typedef struct {
  double tau;
  double level_db;
} estimate;

static double wrap_t(double value)
{
  return value - floor(value + 0.5);
}

/* Spectral lines of the noise-free 2T readback at the fundamental and its odd harmonics */
static void harmonics(crz_chan *chan, double scale, double *line)
{
  const int steps = 4096;
  int h;

  for (h = 0; h < 3; h++) {
    double re = 0.0;
    double im = 0.0;
    int n;

    for (n = 0; n < steps; n++) {
      double t = 4.0 * n / steps;
      double v = crz_chan_analog_ptr(chan, PHASE_POSITION + 64 + t) * scale;
      double angle = 2.0 * PHASE_PI * (2 * h + 1) * t / 4.0;

      re += v * cos(angle);
      im += v * sin(angle);
    }
    line[h] = 2.0 * sqrt(re * re + im * im) / steps;
  }
}

/* Float estimate of a window: angle of the quadrature sums, read as a timing offset */
static estimate float_window(const double *w)
{
  double si = 0.0;
  double sq = 0.0;
  estimate e;
  int g;

  for (g = 0; g < PHASE_GROUPS; g++) {
    si += w[4 * g] - w[4 * g + 2];
    sq += w[4 * g + 3] - w[4 * g + 1];
  }
  e.tau = wrap_t(2.0 * atan2(sq, si) / PHASE_PI - 0.5);
  e.level_db = 20.0 * log10(sqrt(si * si + sq * sq) / (2.0 * PHASE_GROUPS));
  return e;
}

/* ADC code of a sample as the estimator reads it */
static long tap_sample(double value)
{
  return crz_loops_tap(crz_chan_quantize(value));
}

/* Bit-exact estimate of a window: quantized sums through the loop model's estimator */
static estimate exact_window(const double *w)
{
  long si = 0;
  long sq = 0;
  int32_t tau;
  int32_t level;
  estimate e;
  int g;

  for (g = 0; g < PHASE_GROUPS; g++) {
    si += tap_sample(w[4 * g]) - tap_sample(w[4 * g + 2]);
    sq += tap_sample(w[4 * g + 3]) - tap_sample(w[4 * g + 1]);
  }
  crz_loops_estimate(si, sq, &tau, &level);
  e.tau = (double)tau / PHASE_UNITS;
  e.level_db = level / 80.0;
  return e;
}

/* Window samples with the first sample at offset tau, a drift in ppm and a phase ramp */
static void sample_window(crz_chan *chan, double scale, double tau, double ppm, int lanes,
                          int ramp_clock, int ramp_codes, int ramp_total, double *w,
                          double *mean_offset)
{
  double sum = 0.0;
  int n;

  for (n = 0; n < PHASE_WINDOW_SAMPLES; n++) {
    int clock = n / lanes;
    int codes = 0;
    double offset;

    if (ramp_codes != 0 && clock >= ramp_clock) {
      codes = ramp_codes * (clock - ramp_clock + 1);
      if (abs(codes) > abs(ramp_total))
        codes = ramp_total;
    }
    offset = tau + n * ppm * 1e-6 + codes * PHASE_CODE_T;
    w[n] = crz_chan_analog_ptr(chan, PHASE_POSITION + PHASE_WINDOW_START + n + 0.5 + offset) *
           scale;
    sum += offset;
  }
  *mean_offset = sum / PHASE_WINDOW_SAMPLES;
}

/* Float estimate of a sampled window, its angle taken against the mean offset of the samples */
static estimate folded_window(crz_chan *chan, double scale, double tau, double ppm, int lanes,
                              int ramp_clock, int ramp_codes, int ramp_total)
{
  double w[PHASE_WINDOW_SAMPLES];
  double mean;
  estimate fold;

  sample_window(chan, scale, tau, ppm, lanes, ramp_clock, ramp_codes, ramp_total, w, &mean);
  fold = float_window(w);
  fold.tau = wrap_t(fold.tau - mean);
  return fold;
}

/* Reference channel with count NRZ bits written at the sweep position */
static crz_chan *open_channel(double snr_db, int lanes, uint64_t seed, int count,
                              const uint8_t *nrz)
{
  crz_chan_param param;
  crz_chan *chan;

  crz_chan_default(&param);
  param.snr_db = snr_db;
  chan = crz_chan_new(&param, PHASE_TRACK_BITS, lanes, seed);
  if (chan == NULL) {
    printf("TEST FAILED: channel did not open\n");
    return NULL;
  }
  crz_chan_write_ptr(chan, PHASE_POSITION, count, nrz, NULL);
  return chan;
}


/* Closed acquisition: the loop model alone against the channel, decisions off */

#define LOOP_START 10
#define LOOP_CLOCKS 160
#define LOOP_WINDOWS 1

/* clocks of erased track on adc between the sector start and the preamble */
static int gate_lead = 4;

typedef struct {
  int found;
  long end;
  double error;
  double mean_error;
} loop_window;

typedef struct {
  loop_window window[LOOP_WINDOWS];
  double lock_error;
  double freq_error_ppm;
  int freq_loaded;
} loop_result;

static void set_read(crz_chan *chan, double ppm, double gain_db, double offset)
{
  crz_chan_param param = *crz_chan_get_param(chan);

  param.ppm = ppm;
  param.gain_error_db = gain_db;
  param.read_offset = offset;
  crz_chan_configure(chan, &param);
}

/* Timing error of each sample of a gate clock, unwrapped over a window and averaged */
static double window_truth(const double *instant, int lanes, long first_clock, int clocks)
{
  double reference = crz_chan_timing_error(instant[first_clock * lanes]);
  double sum = 0.0;
  int n;

  for (n = 0; n < clocks * lanes; n++)
    sum += reference + wrap_t(crz_chan_timing_error(instant[first_clock * lanes + n]) - reference);
  return wrap_t(sum / (clocks * lanes));
}

static void run_loop(crz_chan *chan, const crz_live_bank *bank, int lanes, double tau0, double ppm,
                     double gain_db, loop_result *result)
{
  static double instant[(LOOP_CLOCKS + 4) * CRZ_MAX_LANES];
  static double applied[(LOOP_CLOCKS + 4) * CRZ_MAX_LANES];
  int8_t pipe[3][CRZ_MAX_LANES];
  crz_live_cfg cfg;
  crz_live_output out;
  crz_live_lanes dec;
  crz_loops loops;
  int clocks = lanes == 8 ? 4 : 8;
  long preamble_sample = (long)(LOOP_START + gate_lead - 2) * lanes;
  long clock;
  int i;

  memset(&cfg, 0, sizeof(cfg));
  cfg.bank[0] = *bank;
  cfg.bank[1] = *bank;
  memset(&dec, 0, sizeof(dec));
  memset(pipe, 0, sizeof(pipe));
  memset(result, 0, sizeof(*result));
  crz_loops_reset(&loops);

  /* place the first preamble sample, gate_lead clocks after the start, at tau0 */
  set_read(chan, ppm, gain_db, tau0 - preamble_sample * ppm * 1e-6);
  crz_chan_read_begin_ptr(chan, PHASE_POSITION - preamble_sample);

  for (clock = 0; clock < LOOP_CLOCKS; clock++) {
    crz_live_input in;
    uint8_t flag[CRZ_MAX_LANES];
    int8_t adc[CRZ_MAX_LANES];
    long gate = clock - LOOP_START;

    /* clock the loops with the adc clock of two AFE calls ago */
    memset(&in, 0, sizeof(in));
    in.rst_n = 1;
    in.valid = gate >= 0;
    in.tag.start = gate == 0;
    for (i = 0; i < lanes; i++) {
      in.adc[i] = in.valid ? pipe[0][i] : 0;
      flag[i] = !in.valid;
    }
    crz_loops_step(&loops, lanes, clock, &cfg, &in, flag, &dec, &out);

    /* catch the coarse window as the model takes it */
    if (loops.coarse_end >= 0 && !result->window[0].found) {
      result->window[0].found = 1;
      result->window[0].end = loops.coarse_end - loops.start;
      result->window[0].error = (double)loops.coarse_tau / PHASE_UNITS;
      result->window[0].mean_error = (double)loops.coarse_mean / PHASE_UNITS;
    }

    /* drive the codes visible in this clock, and delay the samples two clocks */
    crz_chan_clock_ptr(chan, out.gain_code, out.phase_code, NULL, adc);
    memmove(pipe[0], pipe[1], sizeof(pipe[0]));
    memmove(pipe[1], adc, sizeof(pipe[1]));
    if (gate + 2 >= 0 && gate + 2 < LOOP_CLOCKS + 4) {
      for (i = 0; i < lanes; i++) {
        long k = crz_chan_samples_ptr(chan) - lanes + i;
        instant[(gate + 2) * lanes + i] = crz_chan_instant_ptr(chan, k);
        applied[(gate + 2) * lanes + i] =
            crz_chan_instant_ptr(chan, k) - crz_chan_sample_time_ptr(chan, k, 0.0);
      }
    }
    if (clock == LOOP_CLOCKS - 1) {
      result->freq_loaded = 1;
      result->freq_error_ppm = ppm + (double)out.freq / (lanes * (double)PHASE_UNITS) * 1e6;
    }
  }

  /* window estimates against the truth, and the applied-phase averages against the AFE */
  for (i = 0; i < LOOP_WINDOWS; i++) {
    loop_window *w = &result->window[i];
    double truth;
    double mean = 0.0;
    int n;

    if (!w->found || w->end + 2 >= LOOP_CLOCKS)
      continue;
    truth = window_truth(instant, lanes, w->end - clocks + 1, clocks);
    for (n = 0; n < clocks * lanes; n++)
      mean += applied[(w->end - clocks + 1) * lanes + n] - applied[5 * lanes];
    mean /= clocks * lanes;
    w->error = wrap_t(w->error - truth);
    w->mean_error = w->mean_error - mean;
  }

  /* lock: the worst of the last eight preamble samples */
  for (i = CRZ_PREAMBLE_BITS - 8; i < CRZ_PREAMBLE_BITS; i++) {
    double error = crz_chan_timing_error(instant[gate_lead * lanes + i]);
    if (fabs(error) > fabs(result->lock_error))
      result->lock_error = error;
  }
}


/* Design the reference zone and write a fixed data pattern as one NRZ sector */
static int reference_sector(crz_read_zone *zone, uint8_t *nrz)
{
  int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  uint32_t words[CRZ_ZONE_WORDS];
  uint8_t code[CRZ_SECTOR_BITS];
  uint8_t data[CRZ_DATA_BITS];
  int k;

  if (crz_model_design_zone(2.0, 23.0, target, 1, words) < 0) {
    printf("TEST FAILED: zone design failed\n");
    return -1;
  }
  crz_model_zone_unpack(words, 0, zone);
  for (k = 0; k < CRZ_DATA_BITS; k++)
    data[k] = (uint8_t)((k * 7 + k / 5) & 1);
  crz_model_sector_code_bits(data, code);
  crz_model_precode(code, CRZ_SECTOR_BITS, nrz);
  return 0;
}


static int loop_sweep(int points)
{
  int failed = 0;
  static const double ppm_points[5] = {-1000.0, -500.0, 0.0, 500.0, 1000.0};
  static const double gain_points[3] = {-6.0, 0.0, 6.0};
  crz_read_zone zone;
  uint8_t nrz[CRZ_SECTOR_BITS];
  int build;
  int k;

  if (reference_sector(&zone, nrz) < 0) return 1;
  printf("loop row | lanes | ppm | gain (dB) | start (T) | coarse end | coarse error (T) | "
         "coarse U error (T) | freq left (ppm) | "
         "lock (T)\n");

  for (build = 0; build < 2; build++) {
    int lanes = build == 0 ? 8 : 4;
    crz_chan *chan = open_channel(CRZ_CHAN_SNR_OFF, lanes, 1, 600, nrz);
    double worst[LOOP_WINDOWS][2] = {{0.0, 0.0}};
    double worst_u = 0.0;
    double worst_freq = 0.0;
    double worst_lock[2] = {0.0, 0.0};
    int missing = 0;
    int u_outside = 0;
    int locked = 0;
    int runs = 0;
    int f;
    int g;
    int p;

    if (chan == NULL)
      return 1;
    for (f = 0; f < 5; f++) {
      for (g = 0; g < 3; g++) {
        for (p = 0; p < points; p++) {
          double tau0 = -0.5 + (p + 0.5) / points;
          loop_result r;
          int near_edge;
          int w;

          run_loop(chan, &zone.live, lanes, tau0, ppm_points[f], gain_points[g], &r);
          runs++;
          locked += fabs(r.lock_error) <= 0.125;
          missing += !r.window[0].found;
          near_edge = fabs(tau0) > 0.375;
          if (ppm_points[f] == 0.0 && fabs(r.lock_error) > fabs(worst_lock[near_edge]))
            worst_lock[near_edge] = r.lock_error;
          for (w = 0; w < LOOP_WINDOWS; w++) {
            if (!r.window[w].found)
              continue;
            if (fabs(r.window[w].error) > fabs(worst[w][near_edge]))
              worst[w][near_edge] = r.window[w].error;
            if (fabs(r.window[w].mean_error) > fabs(worst_u))
              worst_u = r.window[w].mean_error;
            u_outside += r.window[w].mean_error < -1e-9 || r.window[w].mean_error > PHASE_CODE_T;
          }
          if (fabs(r.freq_error_ppm) > fabs(worst_freq))
            worst_freq = r.freq_error_ppm;
          printf("loop row | %d | %+.0f | %+.0f | %+.4f | %ld | %+.4f | %+.4f | %+.0f | %+.3f\n",
                 lanes, ppm_points[f], gain_points[g], tau0, r.window[0].end, r.window[0].error,
                 r.window[0].mean_error, r.freq_error_ppm, r.lock_error);
        }
      }
    }
    printf("loop sweep: %d lanes, %d of %d sectors locked, worst frequency left %+.0f ppm, "
           "worst applied-phase average %+.4f T\n",
           lanes, locked, runs, worst_freq, worst_u);
    printf("loop sweep: %d lanes, 0 ppm, worst lock error %+.3f T from starts inside +-0.375 T, "
           "%+.3f T outside\n",
           lanes, worst_lock[0], worst_lock[1]);
    for (k = 0; k < LOOP_WINDOWS; k++)
      printf("loop sweep: %d lanes, window %d, worst angle %+.4f T inside +-0.375 T, %+.4f T "
             "outside\n",
             lanes, k + 1, worst[k][0], worst[k][1]);
    if (missing || u_outside) {
      printf("loop sweep: FAILED, %d sectors without a coarse window, %d window averages of "
             "the applied phase outside 0 to 1 code\n",
             missing, u_outside);
      failed = 1;
    }
    crz_chan_free(chan);
  }
  return failed;
}


/* Bias and scatter of the closed acquisition with noise, by start offset */
static int loop_statistics(int buckets, int repeats, double snr_db)
{
  static const double ppm_points[3] = {-1000.0, 0.0, 1000.0};
  static const double gain_points[3] = {-6.0, 0.0, 6.0};
  crz_read_zone zone;
  uint8_t nrz[CRZ_SECTOR_BITS];
  int build;

  if (reference_sector(&zone, nrz) < 0) return 1;
  printf("noise row | lanes | gain (dB) | start (T) | coarse mean (T) | coarse RMS (T) | "
         "freq left mean (ppm) | freq left RMS (ppm) | locked\n");

  for (build = 0; build < 2; build++) {
    int lanes = build == 0 ? 8 : 4;
    crz_chan *chan = open_channel(snr_db, lanes, 7, 600, nrz);
    int g;
    int b;

    if (chan == NULL)
      return 1;
    for (g = 0; g < 3; g++) {
      for (b = 0; b < buckets; b++) {
        double sum = 0.0;
        double square = 0.0;
        double freq_sum = 0.0;
        double freq_square = 0.0;
        int count = 0;
        int runs = 0;
        int locked = 0;
        int n;

        for (n = 0; n < repeats; n++) {
          double tau0 = -0.5 + (b + (n + 0.5) / repeats) / buckets;
          int f = n % 3;
          loop_result r;

          run_loop(chan, &zone.live, lanes, tau0, ppm_points[f], gain_points[g], &r);
          runs++;
          locked += fabs(r.lock_error) <= 0.125;
          if (r.window[0].found) {
            sum += r.window[0].error;
            square += r.window[0].error * r.window[0].error;
            count++;
          }
          freq_sum += r.freq_error_ppm;
          freq_square += r.freq_error_ppm * r.freq_error_ppm;
        }
        count = count ? count : 1;
        printf("noise row | %d | %+.0f | %+.3f | %+.4f | %.4f | %+.0f | %.0f | %d of %d\n", lanes,
               gain_points[g], -0.5 + (b + 0.5) / buckets, sum / count, sqrt(square / count),
               freq_sum / runs, sqrt(freq_square / runs), locked, runs);
      }
    }
    crz_chan_free(chan);
  }
  return 0;
}

static void print_row_header(void)
{
  printf("phase row | offset (T) | fold angle (T) | fold level (dB) | exact -6 dB (T) | "
         "exact 0 dB (T) | exact +6 dB (T) | level -6 dB (dB) | level 0 dB (dB) | "
         "level +6 dB (dB)\n");
}

static int static_sweep(int points)
{
  static const double gains_db[3] = {-6.0, 0.0, 6.0};
  static const int ramp_totals[4] = {16, 32, 48, 64};
  const crz_chan_param *param;
  crz_chan *chan;
  uint8_t code[CRZ_SECTOR_BITS];
  uint8_t nrz[CRZ_SECTOR_BITS];
  uint8_t data[CRZ_DATA_BITS];
  double zone_scale;
  double line[3];
  double worst_fold = 0.0;
  double worst_fold_level = 0.0;
  double worst_exact[3] = {0.0, 0.0, 0.0};
  double worst_level[3] = {0.0, 0.0, 0.0};
  double level_mean[3] = {0.0, 0.0, 0.0};
  double worst_drift = 0.0;
  double fold_angle;
  double fold_level;
  int failed = 0;
  int p;
  int g;

  /* write a sector's preamble and gap on the reference channel, noise off */
  memset(data, 0, sizeof(data));
  crz_model_sector_code_bits(data, code);
  crz_model_precode(code, CRZ_PREAMBLE_BITS, nrz);
  chan = open_channel(CRZ_CHAN_SNR_OFF, 8, 1, CRZ_PREAMBLE_BITS, nrz);
  if (chan == NULL)
    return 1;
  param = crz_chan_get_param(chan);

  /* measure the lines of the 2T pattern at the zone gain */
  zone_scale = param->adc_scale * pow(10.0, (PHASE_GAIN_ZONE - CRZ_CHAN_GAIN_NOMINAL) / 200.0);
  harmonics(chan, zone_scale, line);
  printf("phase sweep: Lorentzian, Du %.1f, gain code %d, %d points per T\n", param->user_density,
         PHASE_GAIN_ZONE, points);
  printf("phase sweep: fundamental %.3f LSB, third harmonic %.4f (%.2f %%), fifth %.5f\n",
         line[0], line[1], 100.0 * line[1] / line[0], line[2]);

  /* the third harmonic folds onto the fundamental backwards and the fifth forwards */
  fold_angle = (line[1] - line[2]) / line[0] * 2.0 / PHASE_PI;
  fold_level = 20.0 * log10(1.0 + (line[1] + line[2]) / line[0]);
  printf("phase sweep: predicted fold, angle %.4f T peak, level %.3f dB peak\n", fold_angle,
         fold_level);

  /* sweep the offset of a steady window over one bit period */
  print_row_header();
  for (p = 0; p <= points; p++) {
    double tau = -0.5 + (double)p / points;
    double w[PHASE_WINDOW_SAMPLES];
    double mean;
    estimate fold = folded_window(chan, zone_scale, tau, 0.0, 8, 0, 0, 0);
    estimate exact[3];

    fold.level_db -= 20.0 * log10(line[0]);
    if (fabs(fold.tau) > fabs(worst_fold))
      worst_fold = fold.tau;
    if (fabs(fold.level_db) > fabs(worst_fold_level))
      worst_fold_level = fold.level_db;
    for (g = 0; g < 3; g++) {
      double scale = zone_scale * pow(10.0, gains_db[g] / 20.0);
      double reference = 20.0 * log10(16.0 * 1.6467602581 * line[0] * scale / zone_scale);

      sample_window(chan, scale, tau, 0.0, 8, 0, 0, 0, w, &mean);
      exact[g] = exact_window(w);
      exact[g].tau = wrap_t(exact[g].tau - mean);
      exact[g].level_db -= reference;
      level_mean[g] += exact[g].level_db / (points + 1);
      if (fabs(exact[g].tau) > fabs(worst_exact[g]))
        worst_exact[g] = exact[g].tau;
      if (fabs(exact[g].level_db) > fabs(worst_level[g]))
        worst_level[g] = exact[g].level_db;
    }
    if (p % (points / 32 > 0 ? points / 32 : 1) == 0 || fabs(tau) > 0.46)
      printf("phase row | %+.4f | %+.4f | %+.3f | %+.4f | %+.4f | %+.4f | %+.3f | %+.3f | %+.3f\n",
             tau, fold.tau, fold.level_db, exact[0].tau, exact[1].tau, exact[2].tau,
             exact[0].level_db, exact[1].level_db, exact[2].level_db);
  }
  printf("phase sweep: worst fold %+.4f T and %+.3f dB\n", worst_fold, worst_fold_level);
  if (fabs(fabs(worst_fold) - fold_angle) > 0.05 * fold_angle ||
      fabs(fabs(worst_fold_level) - fold_level) > 0.05 * fold_level) {
    printf("phase sweep: FAILED, the float windows do not show the predicted fold\n");
    failed = 1;
  }
  for (g = 0; g < 3; g++)
    printf("phase sweep: exact at %+.0f dB, worst angle %+.4f T, level %+.3f dB (mean %+.3f dB)\n",
           gains_db[g], worst_exact[g], worst_level[g], level_mean[g]);

  /* windows that drift by +-1000 ppm, against the mean offset of their samples */
  for (p = 0; p <= points; p++) {
    double tau = -0.5 + (double)p / points;
    int sign;

    for (sign = -1; sign <= 1; sign += 2) {
      estimate fold = folded_window(chan, zone_scale, tau, sign * 1000.0, 8, 0, 0, 0);

      if (fabs(fold.tau) > fabs(worst_drift))
        worst_drift = fold.tau;
    }
  }
  printf("phase sweep: worst fold with +-1000 ppm inside the window %+.4f T\n", worst_drift);

  /* windows that straddle the landing of a correction, against the mean applied offset */
  printf("ramp row | lanes | codes per clock | correction (codes) | first ramp clock | "
         "worst angle (T) | at offset (T)\n");
  for (g = 0; g < 2; g++) {
    int lanes = g == 0 ? 8 : 4;
    int clocks = PHASE_WINDOW_SAMPLES / lanes;
    int step = 2 * lanes;
    int t;
    int c;

    for (t = 0; t < 4; t++) {
      for (c = 1; c < clocks; c++) {
        double worst = 0.0;
        double worst_at = 0.0;

        for (p = 0; p <= points; p++) {
          double tau = -0.5 + (double)p / points;
          estimate fold = folded_window(chan, zone_scale, tau, 0.0, lanes, c, step, ramp_totals[t]);

          if (fabs(fold.tau) > fabs(worst)) {
            worst = fold.tau;
            worst_at = tau;
          }
        }
        printf("ramp row | %d | %d | %d | %d | %+.4f | %+.3f\n", lanes, step, ramp_totals[t], c,
               worst, worst_at);
      }
    }
  }

  crz_chan_free(chan);
  return failed;
}

int main(int argc, char **argv)
{
  int points = argc > 1 ? atoi(argv[1]) : PHASE_POINTS;
  int repeats = argc > 2 ? atoi(argv[2]) : 0;

  gate_lead = argc > 3 ? atoi(argv[3]) : gate_lead;
  int failed = 0;

  if (points < 8 || repeats < 0 || gate_lead < 0) {
    fprintf(stderr, "usage: read_acq_phase [points per T] [sectors per noise bucket] "
                    "[gate lead clocks]\n");
    return 2;
  }

  /* steady windows, then closed acquisition noise-free and with noise */
  failed |= static_sweep(points);
  printf("phase sweep: closed acquisition, noise off\n");
  fflush(stdout);
  failed |= loop_sweep(points / 4);
  if (repeats > 0) {
    printf("phase sweep: closed acquisition at 23 dB, %d sectors per bucket\n", repeats);
    fflush(stdout);
    failed |= loop_statistics(16, repeats, 23.0);
  }
  printf(failed ? "TEST FAILED\n" : "TEST PASSED\n");
  return failed;
}
