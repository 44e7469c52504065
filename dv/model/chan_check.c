/* Channel model checks */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define CHECK_TRACK 8192
#define CHECK_STEP_AT 2000
#define CHECK_STEP_END 5000
#define CHECK_NOISE_LOG2 17
#define CHECK_SNR_TOLERANCE_DB 0.15
#define CHECK_PW50_TOLERANCE 0.005

typedef struct {
  int shape;
  double user_density;
  double snr_db;
} snr_case;

static const snr_case snr_cases[] = {
    {CRZ_SHAPE_LORENTZIAN, 2.0, 20.0}, {CRZ_SHAPE_LORENTZIAN, 2.5, 14.0},
    {CRZ_SHAPE_LORENTZIAN, 1.5, 24.0}, {CRZ_SHAPE_MR, 2.0, 18.0},
    {CRZ_SHAPE_MR, 2.5, 26.0},
};

/* In-place radix-2 FFT */
static void fft(double *re, double *im, int n)
{
  int i;
  int j = 0;
  int len;

  /* reorder by bit reversal */
  for (i = 1; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1)
      j ^= bit;
    j ^= bit;
    if (i < j) {
      double t = re[i];
      re[i] = re[j];
      re[j] = t;
      t = im[i];
      im[i] = im[j];
      im[j] = t;
    }
  }

  /* combine butterflies */
  for (len = 2; len <= n; len <<= 1) {
    double angle = -2.0 * 3.14159265358979323846 / len;
    double wr = cos(angle);
    double wi = sin(angle);
    for (i = 0; i < n; i += len) {
      double cr = 1.0;
      double ci = 0.0;
      int k;
      for (k = 0; k < len / 2; k++) {
        int a = i + k;
        int b = i + k + len / 2;
        double tr = re[b] * cr - im[b] * ci;
        double ti = re[b] * ci + im[b] * cr;
        double nr;
        re[b] = re[a] - tr;
        im[b] = im[a] - ti;
        re[a] += tr;
        im[a] += ti;
        nr = cr * wr - ci * wi;
        ci = cr * wi + ci * wr;
        cr = nr;
      }
    }
  }
}

/* Measure peak and width at half height of an isolated transition */
static void measure_step(const crz_chan *chan, double *peak, double *pw50)
{
  const double step = 1.0 / 256.0;
  double best = -1e9;
  double best_t = 0.0;
  double left = 0.0;
  double right = 0.0;
  double t;
  double previous;

  /* find the peak */
  for (t = CHECK_STEP_AT - 40.0; t < CHECK_STEP_AT + 40.0; t += step) {
    double v = crz_chan_analog_ptr(chan, t);
    if (v > best) {
      best = v;
      best_t = t;
    }
  }

  /* walk out to the half-height crossings on both sides */
  previous = best;
  for (t = best_t - step; t > best_t - 60.0; t -= step) {
    double v = crz_chan_analog_ptr(chan, t);
    if (v < best / 2.0) {
      left = t + step * (best / 2.0 - v) / (previous - v);
      break;
    }
    previous = v;
  }
  previous = best;
  for (t = best_t + step; t < best_t + 60.0; t += step) {
    double v = crz_chan_analog_ptr(chan, t);
    if (v < best / 2.0) {
      right = t - step * (best / 2.0 - v) / (previous - v);
      break;
    }
    previous = v;
  }
  *peak = best;
  *pw50 = right - left;
}

/* Measure the RMS of generated noise in 0..band (cycles per T) from its periodogram */
static double measure_band_rms(crz_chan *chan, double band, double *flatness)
{
  int n = 1 << CHECK_NOISE_LOG2;
  double *re = (double *)malloc(sizeof(double) * (size_t)n);
  double *im = (double *)malloc(sizeof(double) * (size_t)n);
  double power = 0.0;
  double low = 0.0;
  double high = 0.0;
  int last;
  int m;

  for (m = 0; m < n; m++) {
    re[m] = crz_chan_noise_ptr(chan);
    im[m] = 0.0;
  }
  fft(re, im, n);

  /* sum one side of the band and its mirror */
  last = band >= 0.5 ? n / 2 : (int)floor(band * n);
  for (m = 0; m <= last; m++) {
    double bin = (re[m] * re[m] + im[m] * im[m]) / ((double)n * n);
    double weight = (m == 0 || m == n / 2) ? 1.0 : 2.0;
    power += weight * bin;
  }

  /* compare the lower and upper halves of the sampled band */
  for (m = 1; m < n / 2; m++) {
    double bin = re[m] * re[m] + im[m] * im[m];
    if (m < n / 4)
      low += bin;
    else
      high += bin;
  }
  *flatness = low / high;
  free(re);
  free(im);
  return sqrt(power);
}

int crz_chan_check_snr(int seed)
{
  int failures = 0;
  size_t i;

  for (i = 0; i < sizeof(snr_cases) / sizeof(snr_cases[0]); i++) {
    const snr_case *c = &snr_cases[i];
    crz_chan_param param;
    crz_chan *chan;
    uint8_t *x = (uint8_t *)calloc(CHECK_TRACK, 1);
    double user_period = (double)CRZ_CHAN_DATA_BITS / CRZ_CHAN_USER_BITS;
    double expected_pw50 = c->user_density * user_period;
    double peak;
    double pw50;
    double rms;
    double flatness;
    double snr;
    int bad = 0;
    int k;

    crz_chan_default(&param);
    param.shape = c->shape;
    param.user_density = c->user_density;
    param.snr_db = c->snr_db;
    chan = crz_chan_new(&param, CHECK_TRACK, 8, (uint64_t)seed + i);

    /* write one isolated transition */
    for (k = CHECK_STEP_AT; k < CHECK_STEP_END; k++)
      x[k] = 1;
    crz_chan_write_ptr(chan, 0, CHECK_TRACK, x, NULL);
    measure_step(chan, &peak, &pw50);

    /* measure the in-band noise against the measured PW50 */
    rms = measure_band_rms(chan, 1.0 / pw50, &flatness);
    snr = 20.0 * log10(peak / rms);

    if (fabs(pw50 - expected_pw50) > CHECK_PW50_TOLERANCE * expected_pw50)
      bad++;
    if (fabs(snr - c->snr_db) > CHECK_SNR_TOLERANCE_DB)
      bad++;
    if (fabs(flatness - 1.0) > 0.03)
      bad++;
    printf("chan_snr: shape %s Du %.2f: PW50 %.4f T (expect %.4f), peak %.4f, "
           "SNR %.3f dB (asked %.3f), band halves %.4f: %s\n",
           c->shape == CRZ_SHAPE_MR ? "MR" : "Lorentzian", c->user_density, pw50,
           expected_pw50, peak, snr, c->snr_db, flatness, bad ? "FAIL" : "ok");
    failures += bad;
    crz_chan_free(chan);
    free(x);
  }
  return failures;
}

/* Peak position of an isolated transition */
static double peak_position(const crz_chan *chan, double from, double to)
{
  double best = -1e9;
  double best_t = from;
  double t;

  for (t = from; t < to; t += 1.0 / 1024.0) {
    double v = crz_chan_analog_ptr(chan, t);
    if (v > best) {
      best = v;
      best_t = t;
    }
  }
  return best_t;
}

int crz_chan_check_medium(int seed)
{
  crz_chan_param param;
  crz_chan *chan;
  uint8_t x[CHECK_TRACK];
  uint8_t precomp[CHECK_TRACK];
  double base;
  double shifted;
  double level;
  int failures = 0;
  int k;

  crz_chan_default(&param);
  param.shape = CRZ_SHAPE_MR;
  chan = crz_chan_new(&param, CHECK_TRACK, 8, (uint64_t)seed);

  /* delay an isolated transition by its precompensation code */
  printf("chan_medium: precompensation delay\n");
  memset(x, 0, sizeof(x));
  memset(precomp, 0, sizeof(precomp));
  for (k = CHECK_STEP_AT; k < CHECK_STEP_END; k++)
    x[k] = 1;
  crz_chan_write_ptr(chan, 0, CHECK_TRACK, x, precomp);
  base = peak_position(chan, CHECK_STEP_AT - 4.0, CHECK_STEP_AT + 4.0);
  precomp[CHECK_STEP_AT] = 5;
  crz_chan_write_ptr(chan, 0, CHECK_TRACK, x, precomp);
  shifted = peak_position(chan, CHECK_STEP_AT - 4.0, CHECK_STEP_AT + 4.0);
  if (fabs(shifted - base - 5.0 / 32.0) > 2.0 / 1024.0) {
    printf("chan_medium: code 5 moved the peak by %.4f T\n", shifted - base);
    failures++;
  }

  /* cancel the nonlinear shift of a dibit with the matching precompensation */
  printf("chan_medium: nonlinear shift and its precompensation\n");
  {
    uint8_t dibit[CHECK_TRACK];
    double plain[64];
    double largest = 0.0;

    memset(dibit, 0, sizeof(dibit));
    memset(precomp, 0, sizeof(precomp));
    dibit[3000] = 1;
    crz_chan_write_ptr(chan, 0, CHECK_TRACK, dibit, precomp);
    for (k = 0; k < 64; k++)
      plain[k] = crz_chan_analog_ptr(chan, 2990.0 + k * 0.375);
    param.nlts1 = 4.0 / 32.0;
    crz_chan_configure(chan, &param);
    for (k = 0; k < 64; k++)
      largest = fmax(largest, fabs(crz_chan_analog_ptr(chan, 2990.0 + k * 0.375) - plain[k]));
    if (largest < 0.01) {
      printf("chan_medium: nonlinear shift did not change the dibit\n");
      failures++;
    }
    precomp[3001] = 4;
    crz_chan_write_ptr(chan, 0, CHECK_TRACK, dibit, precomp);
    for (k = 0; k < 64; k++)
      if (fabs(crz_chan_analog_ptr(chan, 2990.0 + k * 0.375) - plain[k]) > 1e-12) {
        printf("chan_medium: precompensation does not cancel the shift at %.3f\n",
               2990.0 + k * 0.375);
        failures++;
        break;
      }
    param.nlts1 = 0.0;
    crz_chan_configure(chan, &param);
    memset(precomp, 0, sizeof(precomp));
  }

  /* scale transitions inside a defect */
  printf("chan_medium: defect and asperity\n");
  precomp[CHECK_STEP_AT] = 0;
  crz_chan_write_ptr(chan, 0, CHECK_TRACK, x, precomp);
  level = crz_chan_analog_ptr(chan, base);
  crz_chan_add_defect_ptr(chan, CHECK_STEP_AT - 64, 128, 0.75);
  if (fabs(crz_chan_analog_ptr(chan, base) - 0.25 * level) > 1e-9) {
    printf("chan_medium: defect depth not applied\n");
    failures++;
  }

  /* add an asperity baseline that decays by e over its decay length */
  crz_chan_clear_events_ptr(chan);
  crz_chan_add_asperity_ptr(chan, 3000, 2.0, 40);
  if (fabs(crz_chan_analog_ptr(chan, 3040.0) - 2.0 * exp(-1.0)) > 1e-6 ||
      fabs(crz_chan_analog_ptr(chan, 2999.0)) > 1e-6) {
    printf("chan_medium: asperity baseline wrong\n");
    failures++;
  }

  crz_chan_free(chan);
  printf("chan_medium: %d failures\n", failures);
  return failures;
}

/* Compare one clock of AFE output with readback at the expected instants */
static int expect_clock(crz_chan *chan, int gain_code, int phase_code, const double *instants,
                        double gain, const char *what)
{
  double analog[8];
  double next = crz_chan_next_instant_ptr(chan);
  long first = crz_chan_samples_ptr(chan);
  int8_t adc[8];
  int bad = 0;
  int i;

  crz_chan_clock_ptr(chan, gain_code, phase_code, analog, adc);
  for (i = 0; i < 8; i++) {
    double want = CRZ_CHAN_ADC_SCALE * gain * crz_chan_analog_ptr(chan, instants[i]);
    if (fabs(analog[i] - want) > 1e-9 || adc[i] != crz_chan_quantize(want))
      bad++;
    if (fabs(crz_chan_instant_ptr(chan, first + i) - instants[i]) > 1e-9)
      bad++;
  }
  if (fabs(next - instants[0]) > 1e-9)
    bad++;
  if (bad)
    printf("chan_afe: %s: %d lanes differ\n", what, bad);
  return bad ? 1 : 0;
}

/* Run a fixed frequency offset and gain error with nominal codes */
static int expect_offset(crz_chan *chan, crz_chan_param *param, double ppm, double gain_db,
                         int clocks)
{
  double t[8];
  double gain = pow(10.0, gain_db / 20.0);
  char what[64];
  int failures = 0;
  int clock;
  int i;

  param->ppm = ppm;
  param->gain_error_db = gain_db;
  crz_chan_configure(chan, param);
  crz_chan_read_begin_ptr(chan, 0.0);
  snprintf(what, sizeof(what), "%.0f ppm, %.0f dB", ppm, gain_db);
  printf("chan_afe: %s\n", what);
  for (clock = 0; clock < clocks; clock++) {
    for (i = 0; i < 8; i++)
      t[i] = (clock * 8 + i) * (1.0 + ppm * 1e-6) + 0.5;
    failures += expect_clock(chan, 128, 0, t, gain, what);
  }
  param->ppm = 0.0;
  param->gain_error_db = 0.0;
  crz_chan_configure(chan, param);
  return failures;
}

int crz_chan_check_afe(int seed)
{
  crz_chan_param param;
  crz_chan *chan;
  crz_rng rng;
  uint8_t x[4096];
  double t[8];
  double gain;
  int failures = 0;
  int clock;
  int i;

  crz_chan_default(&param);
  chan = crz_chan_new(&param, 4096, 8, (uint64_t)seed);
  crz_rng_seed(&rng, (uint64_t)seed);
  for (i = 0; i < 4096; i++)
    x[i] = (uint8_t)(crz_rng_next(&rng) & 1u);
  crz_chan_write_ptr(chan, 0, 4096, x, NULL);

  /* nominal codes sample bit centres, lane 0 first */
  printf("chan_afe: nominal codes at bit centres\n");
  crz_chan_read_begin_ptr(chan, 100.0);
  for (clock = 0; clock < 4; clock++) {
    for (i = 0; i < 8; i++)
      t[i] = 100.0 + clock * 8 + i + 0.5;
    failures += expect_clock(chan, 128, 0, t, 1.0, "nominal");
  }

  /* a code applies two calls later, and the phase unwraps by the shorter way */
  printf("chan_afe: code latency and phase wrap\n");
  {
    static const int phase_codes[8] = {120, 2, 2, 65, 1, 1, 1, 1};
    static const double applied[8] = {0, 0, -8, 2, 2, 65, 1, 1};
    static const int gain_codes[8] = {188, 68, 68, 128, 128, 128, 128, 128};
    static const double gain_db[8] = {0, 0, 6, -6, -6, 0, 0, 0};

    crz_chan_read_begin_ptr(chan, 200.0);
    for (clock = 0; clock < 8; clock++) {
      char what[64];
      for (i = 0; i < 8; i++)
        t[i] = 200.0 + clock * 8 + i + 0.5 + applied[clock] / 128.0;
      gain = pow(10.0, gain_db[clock] / 20.0);
      snprintf(what, sizeof(what), "code sequence clock %d", clock);
      failures += expect_clock(chan, gain_codes[clock], phase_codes[clock], t, gain, what);
    }
  }

  /* a phase ramp of -1 code per clock unwraps through 0 into negative time */
  printf("chan_afe: phase ramp through the wrap\n");
  crz_chan_read_begin_ptr(chan, 300.0);
  for (clock = 0; clock < 300; clock++) {
    double applied = clock < 2 ? 0.0 : -(double)(clock - 2);
    for (i = 0; i < 8; i++)
      t[i] = 300.0 + clock * 8 + i + 0.5 + applied / 128.0;
    failures += expect_clock(chan, 128, (128 - clock % 128) & 127, t, 1.0, "phase ramp");
  }

  /* frequency offsets stretch or shrink the sample spacing; gain errors scale the samples */
  failures += expect_offset(chan, &param, 1000.0, 0.0, 400);
  failures += expect_offset(chan, &param, -1000.0, 0.0, 400);
  failures += expect_offset(chan, &param, 0.0, 6.0, 40);
  failures += expect_offset(chan, &param, 0.0, -6.0, 40);
  failures += expect_offset(chan, &param, -500.0, 6.0, 40);

  /* the gain code takes out the gain error */
  printf("chan_afe: gain code against a 6 dB error\n");
  param.gain_error_db = 6.0;
  crz_chan_configure(chan, &param);
  crz_chan_read_begin_ptr(chan, 400.0);
  for (clock = 0; clock < 6; clock++) {
    for (i = 0; i < 8; i++)
      t[i] = 400.0 + clock * 8 + i + 0.5;
    gain = pow(10.0, (clock < 2 ? 6.0 : 0.0) / 20.0);
    failures += expect_clock(chan, 68, 0, t, gain, "gain error");
  }
  param.gain_error_db = 0.0;
  crz_chan_configure(chan, &param);

  /* timing error against the nearest bit centre */
  printf("chan_afe: timing error\n");
  {
    static const double instant[5] = {10.5, 10.75, 11.0, 11.25, 10.2};
    static const double error[5] = {0.0, 0.25, -0.5, -0.25, -0.3};
    for (i = 0; i < 5; i++) {
      if (fabs(crz_chan_timing_error(instant[i]) - error[i]) > 1e-12) {
        printf("chan_afe: timing error of %.2f is %.3f, expected %.3f\n", instant[i],
               crz_chan_timing_error(instant[i]), error[i]);
        failures++;
      }
    }
  }

  /* instants older than the record are refused */
  if (!isnan(crz_chan_instant_ptr(chan, -1)) ||
      !isnan(crz_chan_instant_ptr(chan, crz_chan_samples_ptr(chan)))) {
    printf("chan_afe: an instant outside the record was returned\n");
    failures++;
  }

  crz_chan_free(chan);
  printf("chan_afe: %d failures\n", failures);
  return failures;
}
