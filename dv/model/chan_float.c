/* Floating-point read channel */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define FLOAT_CHUNK 65536
#define FLOAT_EDGE 128
#define FLOAT_MAX_TAPS 32
#define FLOAT_PATTERNS 8
#define FLOAT_HISTORY 48

void crz_float_default(crz_float_cfg *cfg)
{
  memset(cfg, 0, sizeof(*cfg));
  crz_chan_default(&cfg->channel);
  cfg->channel.snr_db = 20.0;
  cfg->eq_taps = 10;
  cfg->noise_predictive = 1;
  cfg->train_bits = 20000;
  cfg->bits = 1000000;
  cfg->seed = 1;
  cfg->detune = 0.5;
  cfg->lms_step = 0.002;
  cfg->gain_step = 0.001;
  cfg->timing_kp = 0.002;
  cfg->timing_ki = 0.00001;
  cfg->adapt_bits = 60000;
}

/* Solve a symmetric positive system in place by Cholesky */
static int solve(double *a, double *b, int n)
{
  int i;
  int j;
  int k;

  for (j = 0; j < n; j++) {
    double d = a[j * n + j];
    for (k = 0; k < j; k++)
      d -= a[j * n + k] * a[j * n + k];
    if (d <= 0.0)
      return -1;
    d = sqrt(d);
    a[j * n + j] = d;
    for (i = j + 1; i < n; i++) {
      double s = a[i * n + j];
      for (k = 0; k < j; k++)
        s -= a[i * n + k] * a[j * n + k];
      a[i * n + j] = s / d;
    }
  }

  /* forward and back substitution */
  for (i = 0; i < n; i++) {
    for (k = 0; k < i; k++)
      b[i] -= a[i * n + k] * b[k];
    b[i] /= a[i * n + i];
  }
  for (i = n - 1; i >= 0; i--) {
    for (k = i + 1; k < n; k++)
      b[i] -= a[k * n + i] * b[k];
    b[i] /= a[i * n + i];
  }
  return 0;
}

/* Record a chunk of NRZ bits */
static void record_chunk(const crz_float_cfg *cfg, crz_chan *chan, crz_rng *rng, uint8_t *x, int count)
{
  int k;

  if (cfg->source != NULL) {
    cfg->source(cfg->source_context, x, count);
  } else {
    for (k = 0; k < count; k++)
      x[k] = (uint8_t)(crz_rng_next(rng) >> 63);
  }
  crz_chan_erase_ptr(chan);
  crz_chan_write_ptr(chan, 0, count, x, NULL);
}

/* Record a chunk and sample it at the bit centres */
static void make_chunk(const crz_float_cfg *cfg, crz_chan *chan, crz_rng *rng, uint8_t *x, double *r,
                       int count)
{
  int k;

  record_chunk(cfg, chan, rng, x, count);
  for (k = 0; k < count; k++)
    r[k] = crz_chan_analog_ptr(chan, k + 0.5) + crz_chan_noise_ptr(chan);
}

static double ideal(const int *g, const uint8_t *x, int k)
{
  double level = 0.0;
  int j;

  for (j = 0; j < 3; j++) {
    int bit = k - j >= 0 ? x[k - j] : 0;
    level += g[j] * (bit ? 1.0 : -1.0);
  }
  return level;
}

/* Equalizer output y(k) = sum f(i) r(k + delay - i) */
static void equalize(const double *f, int taps, int delay, const double *r, int count, double *y)
{
  int k;
  int i;

  for (k = 0; k < count; k++) {
    double s = 0.0;
    for (i = 0; i < taps; i++) {
      int n = k + delay - i;
      if (n >= 0 && n < count)
        s += f[i] * r[n];
    }
    y[k] = s;
  }
}

/* Least-squares equalizer toward the target, best over every delay */
static double design_equalizer(const int *g, int taps, const uint8_t *x, const double *r,
                               int count, double *f, int *delay)
{
  double a[FLOAT_MAX_TAPS * FLOAT_MAX_TAPS];
  double b[FLOAT_MAX_TAPS];
  double best = 1e300;
  int d;

  for (d = 0; d < taps; d++) {
    double mse = 0.0;
    int i;
    int j;
    int k;

    memset(a, 0, sizeof(a));
    memset(b, 0, sizeof(b));
    for (k = taps; k < count - taps; k++) {
      double want = ideal(g, x, k);
      for (i = 0; i < taps; i++) {
        double ri = r[k + d - i];
        b[i] += ri * want;
        for (j = 0; j <= i; j++)
          a[i * taps + j] += ri * r[k + d - j];
      }
    }
    for (i = 0; i < taps; i++)
      for (j = i + 1; j < taps; j++)
        a[i * taps + j] = a[j * taps + i];
    if (solve(a, b, taps) != 0)
      continue;

    /* keep the delay with the smallest error */
    for (k = taps; k < count - taps; k++) {
      double s = -ideal(g, x, k);
      for (i = 0; i < taps; i++)
        s += b[i] * r[k + d - i];
      mse += s * s;
    }
    mse /= (count - 2 * taps);
    if (mse < best) {
      best = mse;
      *delay = d;
      memcpy(f, b, sizeof(double) * (size_t)taps);
    }
  }
  return best;
}

/* Mean of r(k + delay - i) times the target level of bit k, for i = -8..31 at amp[i + 8] */
static void amplitude_vector(const int *g, int delay, const uint8_t *x, const double *r, int count,
                             double *amp)
{
  int i;
  int k;

  for (i = -8; i < 32; i++) {
    double sum = 0.0;
    for (k = 48; k < count - 48; k++)
      sum += r[k + delay - i] * ideal(g, x, k);
    amp[i + 8] = count > 96 ? sum / (count - 96) : 0.0;
  }
}

/* Pattern index of bits x(k), x(k-1), x(k-2) with x(k) as bit 0 */
static int pattern_of(int b0, int b1, int b2)
{
  return b0 | (b1 << 1) | (b2 << 2);
}

/* Train the data-dependent noise predictors */
static void train_predictors(const int *g, const uint8_t *x, const double *y, int count,
                             double predictor[FLOAT_PATTERNS][2],
                             double variance[FLOAT_PATTERNS])
{
  double a[FLOAT_PATTERNS][4];
  double b[FLOAT_PATTERNS][2];
  double n[FLOAT_PATTERNS];
  double e2[FLOAT_PATTERNS];
  int p;
  int k;

  memset(a, 0, sizeof(a));
  memset(b, 0, sizeof(b));
  memset(n, 0, sizeof(n));
  memset(e2, 0, sizeof(e2));
  for (k = 8; k < count - 8; k++) {
    double e0 = y[k] - ideal(g, x, k);
    double e1 = y[k - 1] - ideal(g, x, k - 1);
    double e2v = y[k - 2] - ideal(g, x, k - 2);
    p = pattern_of(x[k], x[k - 1], x[k - 2]);
    a[p][0] += e1 * e1;
    a[p][1] += e1 * e2v;
    a[p][3] += e2v * e2v;
    b[p][0] += e0 * e1;
    b[p][1] += e0 * e2v;
    n[p] += 1.0;
  }
  for (p = 0; p < FLOAT_PATTERNS; p++) {
    double m[4] = {a[p][0], a[p][1], a[p][1], a[p][3]};
    double v[2] = {b[p][0], b[p][1]};
    if (n[p] < 16.0 || solve(m, v, 2) != 0) {
      v[0] = 0.0;
      v[1] = 0.0;
    }
    predictor[p][0] = v[0];
    predictor[p][1] = v[1];
  }

  /* residual variance per pattern */
  for (k = 8; k < count - 8; k++) {
    double e0 = y[k] - ideal(g, x, k);
    double e1 = y[k - 1] - ideal(g, x, k - 1);
    double e2v = y[k - 2] - ideal(g, x, k - 2);
    double s;
    p = pattern_of(x[k], x[k - 1], x[k - 2]);
    s = e0 - predictor[p][0] * e1 - predictor[p][1] * e2v;
    e2[p] += s * s;
  }
  for (p = 0; p < FLOAT_PATTERNS; p++)
    variance[p] = n[p] > 0.0 && e2[p] > 0.0 ? e2[p] / n[p] : 1.0;
}

/*
 * Viterbi over the NRZ bits. The state is the last four bits, x(k-1) in bit 0. With the noise
 * predictor off every pattern has zero taps and equal variance, which is the plain 4-state
 * detector written on 16 states.
 */
static void viterbi(const int *g, const double *y, int count,
                    const double predictor[FLOAT_PATTERNS][2],
                    const double variance[FLOAT_PATTERNS], uint8_t *decided)
{
  double metric[16];
  double next[16];
  uint64_t history[16];
  uint64_t next_history[16];
  double log_variance[FLOAT_PATTERNS];
  int s;
  int k;
  int p;

  for (p = 0; p < FLOAT_PATTERNS; p++)
    log_variance[p] = log(variance[p]);
  for (s = 0; s < 16; s++) {
    metric[s] = s == 0 ? 0.0 : 1e30;
    history[s] = 0;
  }

  for (k = 0; k < count + FLOAT_HISTORY; k++) {
    int best = 0;

    /* extend every state by both bits */
    for (s = 0; s < 16; s++)
      next[s] = 1e300;
    for (s = 0; s < 16; s++) {
      int bit;
      if (metric[s] >= 1e29)
        continue;
      for (bit = 0; bit < 2; bit++) {
        int h[5];
        int ns = ((s << 1) | bit) & 15;
        double level[3];
        double e;
        double m;
        int j;

        h[0] = bit;
        for (j = 0; j < 4; j++)
          h[j + 1] = (s >> j) & 1;
        for (j = 0; j < 3; j++)
          level[j] = g[0] * (2 * h[j] - 1) + g[1] * (2 * h[j + 1] - 1) + g[2] * (2 * h[j + 2] - 1);
        if (k < count) {
          double e1 = k >= 1 ? y[k - 1] - level[1] : 0.0;
          double e2 = k >= 2 ? y[k - 2] - level[2] : 0.0;
          p = pattern_of(h[0], h[1], h[2]);
          e = y[k] - level[0] - predictor[p][0] * e1 - predictor[p][1] * e2;
          m = metric[s] + e * e / variance[p] + log_variance[p];
        } else {
          m = metric[s];
        }
        if (m < next[ns]) {
          next[ns] = m;
          next_history[ns] = (history[s] << 1) | (uint64_t)bit;
        }
      }
    }
    for (s = 0; s < 16; s++) {
      metric[s] = next[s];
      history[s] = next_history[s];
      if (metric[s] < metric[best])
        best = s;
    }

    /* release the bit FLOAT_HISTORY - 1 steps back on the best path */
    if (k >= FLOAT_HISTORY - 1 && k - (FLOAT_HISTORY - 1) < count)
      decided[k - (FLOAT_HISTORY - 1)] = (uint8_t)((history[best] >> (FLOAT_HISTORY - 1)) & 1u);
  }
}

static int target_valid(const int *g)
{
  return g[0] + g[1] + g[2] == 0 && abs(g[0]) + abs(g[1]) + abs(g[2]) <= 7 &&
         abs(g[0]) + abs(g[1]) + abs(g[2]) > 0 && g[0] > 0 && g[0] <= 7 && g[1] >= -8 &&
         g[1] <= 7 && g[2] >= -8;
}

/* Floating-point loops: LMS equalizer, AGC and timing, all driven by the written bits */
typedef struct {
  int taps;
  int delay;
  int main_tap;
  double f[FLOAT_MAX_TAPS];
  double step;
  double gain;
  double phase;
  double freq;
  double energy;
  double amplitude;
  double drift;
  long samples;
} float_loops;

/*
 * Sample one chunk through the loops and equalize it. Sample n is taken at n + 0.5 plus the
 * read offset, the frequency drift and the loop phase, so the loop sees the same impairments as
 * the AFE model. Adaptation skips the chunk edges, where the track was rewritten.
 */
static double run_loops(const crz_float_cfg *cfg, crz_chan *chan, float_loops *loops, const int *g,
                        const uint8_t *x, double *r, double *y, int count, int adapt, double *phase_min,
                        double *phase_max)
{
  const crz_chan_param *channel = &cfg->channel;
  double error_power = 0.0;
  long counted = 0;
  int n;

  for (n = 0; n < count + loops->delay; n++) {
    int k = n - loops->delay;
    int i;

    /* sample at the loop phase */
    if (n < count) {
      double t = n + 0.5 + channel->read_offset + loops->drift + loops->phase;
      r[n] = loops->amplitude * loops->gain * (crz_chan_analog_ptr(chan, t) + crz_chan_noise_ptr(chan));
      loops->drift += channel->ppm * 1e-6;
    }
    if (k < 0)
      continue;

    /* equalize bit k */
    y[k] = 0.0;
    for (i = 0; i < loops->taps; i++) {
      int m = k + loops->delay - i;
      if (m >= 0 && m < count)
        y[k] += loops->f[i] * r[m];
    }

    if (k >= FLOAT_EDGE && k < count - FLOAT_EDGE) {
      double want = ideal(g, x, k);
      double error = y[k] - want;
      double detector;

      error_power += error * error;
      counted++;
      if (phase_min != NULL && loops->phase < *phase_min)
        *phase_min = loops->phase;
      if (phase_max != NULL && loops->phase > *phase_max)
        *phase_max = loops->phase;
      if (!adapt)
        continue;

      /* LMS on every tap but the main one, which the AGC owns */
      for (i = 0; i < loops->taps; i++)
        if (i != loops->main_tap)
          loops->f[i] -= loops->step * error * r[k + loops->delay - i];

      /* zero-forcing AGC */
      loops->gain -= cfg->gain_step * error * want / loops->energy;

      /* Mueller-Muller timing detector and second-order loop */
      detector = (ideal(g, x, k - 1) * y[k] - want * y[k - 1]) / loops->energy;
      loops->freq += cfg->timing_ki * detector;
      loops->phase += cfg->timing_kp * detector + loops->freq;
    }
  }
  loops->samples += count;
  return counted > 0 ? error_power / (double)counted : 0.0;
}

/* Start the loops from the least-squares taps, detuned */
static void start_loops(const crz_float_cfg *cfg, const int *g, const double *f, int taps, int delay,
                        const double *r, int count, float_loops *loops)
{
  double power = 0.0;
  double largest = 0.0;
  int i;
  int k;

  memset(loops, 0, sizeof(*loops));
  loops->taps = taps;
  loops->delay = delay;
  for (i = 0; i < taps; i++) {
    if (fabs(f[i]) > largest) {
      largest = fabs(f[i]);
      loops->main_tap = i;
    }
  }
  for (i = 0; i < taps; i++)
    loops->f[i] = i == loops->main_tap ? f[i] : (1.0 - cfg->detune) * f[i];
  for (k = 0; k < count; k++)
    power += r[k] * r[k];
  power = count > 0 ? power / count : 1.0;
  loops->step = cfg->lms_step / (taps * (power > 0.0 ? power : 1.0));
  loops->gain = 1.0;
  loops->energy = g[0] * g[0] + g[1] * g[1] + g[2] * g[2];
  loops->amplitude = pow(10.0, cfg->channel.gain_error_db / 20.0);
}

int crz_float_run(const crz_float_cfg *cfg, crz_float_result *result)
{
  crz_chan *chan;
  crz_rng rng;
  uint8_t *x;
  uint8_t *decided;
  double *r;
  double *y;
  double f[FLOAT_MAX_TAPS];
  double predictor[FLOAT_PATTERNS][2];
  double variance[FLOAT_PATTERNS];
  float_loops loops;
  int g[3];
  int delay = 0;
  int taps = cfg->eq_taps > 0 && cfg->eq_taps <= FLOAT_MAX_TAPS ? cfg->eq_taps : 10;
  int train = cfg->train_bits < FLOAT_CHUNK ? (int)cfg->train_bits : FLOAT_CHUNK;
  long counted = 0;
  double error_power = 0.0;
  long error_chunks = 0;
  int p;

  memset(result, 0, sizeof(*result));
  chan = crz_chan_new(&cfg->channel, FLOAT_CHUNK, 1, cfg->seed);
  x = (uint8_t *)malloc(FLOAT_CHUNK);
  decided = (uint8_t *)malloc(FLOAT_CHUNK);
  r = (double *)malloc(sizeof(double) * FLOAT_CHUNK);
  y = (double *)malloc(sizeof(double) * FLOAT_CHUNK);
  if (!chan || !x || !decided || !r || !y)
    return -1;
  crz_rng_seed(&rng, cfg->seed ^ 0x5A5A5A5Aull);

  /* train the equalizer and pick the target */
  make_chunk(cfg, chan, &rng, x, r, train);
  memcpy(g, cfg->target, sizeof(g));
  if (g[0] == 0 && g[1] == 0 && g[2] == 0) {
    double best = -1e300;
    int c[3];
    for (c[0] = 1; c[0] <= 7; c[0]++)
      for (c[1] = -7; c[1] <= 7; c[1]++) {
        double ff[FLOAT_MAX_TAPS];
        double mse;
        double quality;
        int d = 0;
        c[2] = -c[0] - c[1];
        if (!target_valid(c))
          continue;

        /* rank targets by signal energy over equalized error */
        mse = design_equalizer(c, taps, x, r, train, ff, &d);
        quality = (c[0] * c[0] + c[1] * c[1] + c[2] * c[2]) / mse;
        if (quality > best) {
          best = quality;
          memcpy(g, c, sizeof(g));
        }
      }
  }
  result->mse = design_equalizer(g, taps, x, r, train, f, &delay);
  memcpy(result->target, g, sizeof(g));
  result->eq_delay = delay;
  amplitude_vector(g, delay, x, r, train, result->eq_amp);

  /* adapt from detuned taps, then train the predictors on the adapted output */
  if (cfg->adaptive) {
    long adapted = 0;
    int first = 1;

    start_loops(cfg, g, f, taps, delay, r, train, &loops);
    while (adapted < cfg->adapt_bits) {
      double mse;
      record_chunk(cfg, chan, &rng, x, FLOAT_CHUNK);
      mse = run_loops(cfg, chan, &loops, g, x, r, y, first ? 2000 + 2 * FLOAT_EDGE : FLOAT_CHUNK, 1, NULL,
                      NULL);
      if (first)
        result->start_mse = mse;
      adapted += first ? 2000 : FLOAT_CHUNK - 2 * FLOAT_EDGE;
      first = 0;
    }
    record_chunk(cfg, chan, &rng, x, train);
    result->mse = run_loops(cfg, chan, &loops, g, x, r, y, train, 1, NULL, NULL);
    memcpy(f, loops.f, sizeof(double) * (size_t)taps);
    result->phase_min = loops.phase;
    result->phase_max = loops.phase;
  } else {
    equalize(f, taps, delay, r, train, y);
  }
  memcpy(result->eq, f, sizeof(double) * (size_t)taps);
  result->snr_eq_db = 10.0 * log10((g[0] * g[0] + g[1] * g[1] + g[2] * g[2]) / result->mse);

  /* train the noise predictors on equalized samples */
  if (cfg->noise_predictive) {
    train_predictors(g, x, y, train, predictor, variance);
  } else {
    for (p = 0; p < FLOAT_PATTERNS; p++) {
      predictor[p][0] = 0.0;
      predictor[p][1] = 0.0;
      variance[p] = 1.0;
    }
  }

  /* detect chunk by chunk, leaving out the chunk edges */
  while (counted < cfg->bits) {
    int k;
    if (cfg->adaptive) {
      record_chunk(cfg, chan, &rng, x, FLOAT_CHUNK);
      error_power += run_loops(cfg, chan, &loops, g, x, r, y, FLOAT_CHUNK, 1, &result->phase_min,
                               &result->phase_max);
      error_chunks++;
    } else {
      make_chunk(cfg, chan, &rng, x, r, FLOAT_CHUNK);
      equalize(f, taps, delay, r, FLOAT_CHUNK, y);
    }
    viterbi(g, y, FLOAT_CHUNK, predictor, variance, decided);
    for (k = FLOAT_EDGE; k < FLOAT_CHUNK - FLOAT_EDGE && counted < cfg->bits; k++) {
      int c_true = x[k] ^ x[k - 1];
      int c_found = decided[k] ^ decided[k - 1];
      result->errors_x += decided[k] != x[k];
      result->errors_c += c_true != c_found;
      counted++;
    }
  }
  result->bits = counted;
  result->ber = (double)result->errors_c / (double)counted;
  if (cfg->adaptive) {
    result->mse = error_power / (double)error_chunks;
    result->snr_eq_db = 10.0 * log10((g[0] * g[0] + g[1] * g[1] + g[2] * g[2]) / result->mse);
    result->gain = loops.gain;
    result->phase = loops.phase;
    memcpy(result->eq, loops.f, sizeof(double) * (size_t)taps);
  }

  crz_chan_free(chan);
  free(x);
  free(decided);
  free(r);
  free(y);
  return 0;
}

double crz_float_ber(double snr_db, double user_density, int bits, int seed)
{
  crz_float_cfg cfg;
  crz_float_result result;

  crz_float_default(&cfg);
  cfg.channel.snr_db = snr_db;
  cfg.channel.user_density = user_density;
  cfg.bits = bits;
  cfg.seed = (uint64_t)(uint32_t)seed;
  if (crz_float_run(&cfg, &result) != 0)
    return -1.0;
  return result.ber;
}

double crz_float_snr_for_ber(double target_ber, double user_density, int bits, int seed)
{
  double previous_snr = 0.0;
  double previous_ber = 0.0;
  double snr;

  /* step up 1 dB at a time, then interpolate log BER between the bracketing points */
  for (snr = 10.0; snr <= 40.0; snr += 1.0) {
    double ber = crz_float_ber(snr, user_density, bits, seed);
    if (ber < 0.0)
      return -1.0;
    if (ber <= target_ber) {
      if (snr == 10.0 || ber == 0.0)
        return snr;
      return previous_snr + (log10(previous_ber) - log10(target_ber)) /
                                (log10(previous_ber) - log10(ber));
    }
    previous_snr = snr;
    previous_ber = ber;
  }
  return -1.0;
}

int crz_float_check(int seed)
{
  static const double snr[] = {16.0, 20.0, 24.0};
  crz_float_cfg cfg;
  crz_float_result result;
  double previous = 1.0;
  double plain;
  double detuned;
  int failures = 0;
  size_t i;

  /* decide a noiseless channel without error */
  crz_float_default(&cfg);
  cfg.seed = (uint64_t)(uint32_t)seed;
  cfg.channel.snr_db = CRZ_CHAN_SNR_OFF;
  cfg.bits = 100000;
  crz_float_run(&cfg, &result);
  printf("chan_float: noiseless, target [%d %d %d], %ld errors in %ld bits\n", result.target[0],
         result.target[1], result.target[2], result.errors_c, result.bits);
  if (result.errors_c != 0 || result.bits != cfg.bits)
    failures++;

  /* lower the error rate as the SNR rises */
  for (i = 0; i < sizeof(snr) / sizeof(snr[0]); i++) {
    cfg.channel.snr_db = snr[i];
    cfg.bits = 200000;
    crz_float_run(&cfg, &result);
    printf("chan_float: Du %.2f SNR %.1f dB: BER %.3g (%ld errors)\n",
           cfg.channel.user_density, snr[i], result.ber, result.errors_c);
    if (!(result.ber < previous) || (snr[i] <= 16.0 && result.errors_c == 0))
      failures++;
    previous = result.ber;
  }

  /* noise prediction must beat the plain detector on coloured noise */
  cfg.channel.snr_db = 20.0;
  crz_float_run(&cfg, &result);
  cfg.noise_predictive = 0;
  crz_float_run(&cfg, &result);
  plain = result.ber;
  cfg.noise_predictive = 1;
  crz_float_run(&cfg, &result);
  printf("chan_float: SNR 20 dB: noise-predictive BER %.3g, plain BER %.3g\n", result.ber, plain);
  if (!(result.ber < plain))
    failures++;

  /* the loops must recover detuned taps, a phase offset, a frequency offset and a gain error */
  cfg.target[0] = 3;
  cfg.target[1] = 0;
  cfg.target[2] = -3;
  crz_float_run(&cfg, &result);
  plain = result.ber;
  cfg.adaptive = 1;
  cfg.lms_step = 0.0;
  cfg.gain_step = 0.0;
  cfg.timing_kp = 0.0;
  cfg.timing_ki = 0.0;
  crz_float_run(&cfg, &result);
  detuned = result.ber;
  crz_float_default(&cfg);
  cfg.seed = (uint64_t)(uint32_t)seed;
  cfg.bits = 200000;
  cfg.target[0] = 3;
  cfg.target[1] = 0;
  cfg.target[2] = -3;
  cfg.adaptive = 1;
  cfg.channel.read_offset = 0.15;
  cfg.channel.ppm = 300.0;
  cfg.channel.gain_error_db = 2.0;
  crz_float_run(&cfg, &result);
  printf("chan_float: SNR 20 dB, target [3 0 -3]: least squares BER %.3g, detuned taps %.3g, adaptive with "
         "a 0.15 T offset, 300 ppm and +2 dB %.3g (gain %.3f)\n",
         plain, detuned, result.ber, result.gain);
  if (!(result.ber < 1.3 * plain) || !(result.ber < 0.5 * detuned))
    failures++;

  printf("chan_float: %d failures\n", failures);
  return failures;
}
