/* Head, medium and AFE model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define CHAN_HANDLES 8
#define CHAN_EVENTS 32
#define CHAN_PI 3.14159265358979323846
#define CHAN_INSTANTS (1 << 17)

typedef struct {
  int position;
  int length;
  double level;
} chan_event;

struct crz_chan {
  crz_chan_param param;
  int track_bits;
  int lanes;

  /* written track */
  uint8_t *x;
  uint8_t *precomp;
  float *shift;
  float *widen;

  /* injected defects and asperities */
  chan_event defect[CHAN_EVENTS];
  int defects;
  chan_event asperity[CHAN_EVENTS];
  int asperities;

  /* derived shape */
  double pw50;
  double width_lead;
  double width_trail;
  int span;
  double sigma_sample;

  /* random streams: medium noise is fixed at write, electronics noise per sample */
  crz_rng write_rng;
  crz_rng read_rng;

  /* read timeline */
  double base;
  long samples;
  double phase;
  int last_phase_code;
  int pending_gain[CRZ_CHAN_CODE_LATENCY];
  int pending_phase[CRZ_CHAN_CODE_LATENCY];

  /* sampling instants of the newest samples, by sample number */
  double *instant;
};

static crz_chan *handle_table[CHAN_HANDLES];

/* Random numbers */

static uint64_t splitmix64(uint64_t *state)
{
  uint64_t z;

  *state += 0x9E3779B97F4A7C15ull;
  z = *state;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void crz_rng_seed(crz_rng *rng, uint64_t seed)
{
  uint64_t state = seed;
  int i;

  for (i = 0; i < 4; i++)
    rng->s[i] = splitmix64(&state);
  rng->spare_valid = 0;
  rng->spare = 0.0;
}

static uint64_t rotl(uint64_t value, int bits)
{
  return (value << bits) | (value >> (64 - bits));
}

uint64_t crz_rng_next(crz_rng *rng)
{
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;

  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double crz_rng_uniform(crz_rng *rng)
{
  return (double)(crz_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

double crz_rng_gauss(crz_rng *rng)
{
  double u;
  double v;
  double s;

  if (rng->spare_valid) {
    rng->spare_valid = 0;
    return rng->spare;
  }

  /* draw a pair by the polar method and keep one */
  do {
    u = 2.0 * crz_rng_uniform(rng) - 1.0;
    v = 2.0 * crz_rng_uniform(rng) - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  s = sqrt(-2.0 * log(s) / s);
  rng->spare = v * s;
  rng->spare_valid = 1;
  return u * s;
}

/* Parameters */

void crz_chan_default(crz_chan_param *param)
{
  memset(param, 0, sizeof(*param));
  param->user_density = CRZ_CHAN_DU_REF;
  param->shape = CRZ_SHAPE_LORENTZIAN;
  param->snr_db = CRZ_CHAN_SNR_OFF;
  param->mr_ratio = 1.25;
  param->adc_scale = CRZ_CHAN_ADC_SCALE;
}

double crz_chan_code_rate(void)
{
  return (double)CRZ_CHAN_USER_BITS / (double)CRZ_CHAN_DATA_BITS;
}

double crz_chan_pw50_for(double user_density)
{
  return user_density / crz_chan_code_rate();
}

double crz_chan_sigma_for(double snr_db, double pw50)
{
  double band;

  if (snr_db >= CRZ_CHAN_SNR_OFF)
    return 0.0;

  /*
   * Convert the in-band RMS into a per-sample RMS. The sampler sees white noise up to
   * 1/(2T), and only 1/PW50 of that band counts in the SNR, so the sample variance is
   * larger by PW50/(2T) when PW50 exceeds 2T.
   */
  band = pow(10.0, -snr_db / 20.0);
  if (pw50 > 2.0)
    return band * sqrt(pw50 / 2.0);
  return band;
}

static void derive(crz_chan *chan)
{
  const crz_chan_param *p = &chan->param;
  double ratio = p->mr_ratio > 0.0 ? p->mr_ratio : 1.0;

  chan->pw50 = crz_chan_pw50_for(p->user_density);
  chan->width_lead = 2.0 * chan->pw50 / (1.0 + ratio);
  chan->width_trail = chan->width_lead * ratio;
  chan->span = (int)ceil(24.0 * chan->pw50);
  if (chan->span < 16)
    chan->span = 16;
  chan->sigma_sample =
      p->noise_rms > 0.0 ? p->noise_rms : crz_chan_sigma_for(p->snr_db, chan->pw50);
}

static double sinc(double u)
{
  return u == 0.0 ? 1.0 : sin(CHAN_PI * u) / (CHAN_PI * u);
}

/* Step response */

static double step_response(const crz_chan *chan, double t, double scale)
{
  double u;
  double w;

  /*
   * Band-limited PR4: each transition reads 1 at the two bit centres after it and 0 at every
   * other one, so bit k samples half of a(k) - a(k-2)
   */
  if (chan->param.shape == CRZ_SHAPE_PR4) {
    u = t / scale;
    return (sinc(u - 0.5) + sinc(u - 1.5)) / scale;
  }

  /* keep the area constant, so a wider transition has a lower peak */
  if (chan->param.shape == CRZ_SHAPE_MR) {
    w = (t < 0.0 ? chan->width_lead : chan->width_trail) * scale;
    u = 2.0 * t / w;
    return exp(-log(2.0) * u * u) / scale;
  }
  u = 2.0 * t / (chan->pw50 * scale);
  return 1.0 / (1.0 + u * u) / scale;
}

static int bit_at(const crz_chan *chan, int k)
{
  if (k < 0 || k >= chan->track_bits)
    return 0;
  return chan->x[k];
}

static int transition_at(const crz_chan *chan, int k)
{
  return bit_at(chan, k) != bit_at(chan, k - 1);
}

static double defect_gain(const crz_chan *chan, int k)
{
  double gain = 1.0;
  int i;

  for (i = 0; i < chan->defects; i++) {
    const chan_event *d = &chan->defect[i];
    if (k >= d->position && k < d->position + d->length)
      gain *= 1.0 - d->level;
  }
  return gain;
}

/* Readback at track position t (bit k spans k..k+1), without electronics noise */
double crz_chan_analog_ptr(const crz_chan *chan, double t)
{
  const crz_chan_param *p = &chan->param;
  double z = 0.0;
  double position;
  double amplitude;
  int centre = (int)floor(t);
  int k;
  int i;

  /* sum the transitions in reach */
  for (k = centre - chan->span; k <= centre + chan->span; k++) {
    int sign;
    int neighbours;

    if (!transition_at(chan, k))
      continue;
    sign = bit_at(chan, k) ? 1 : -1;

    /* place it: precompensation later, nonlinear shift earlier, jitter */
    position = (double)k;
    if (k >= 0 && k < chan->track_bits) {
      position += chan->precomp[k] / 32.0 + chan->shift[k];
    }
    if (p->nlts1 != 0.0 || p->nlts2 != 0.0) {
      if (transition_at(chan, k - 1))
        position -= p->nlts1;
      else if (transition_at(chan, k - 2))
        position -= p->nlts2;
    }

    /* partial erasure of close neighbours, and media defects */
    amplitude = 1.0;
    if (p->partial_erasure != 0.0) {
      neighbours = transition_at(chan, k - 1) + transition_at(chan, k + 1);
      amplitude = pow(1.0 - p->partial_erasure, neighbours);
    }
    if (chan->defects)
      amplitude *= defect_gain(chan, k);

    z += sign * amplitude *
         step_response(chan, t - position,
                       1.0 + ((k >= 0 && k < chan->track_bits) ? chan->widen[k] : 0.0));
  }

  /* MR asymmetry */
  z += p->mr_asymmetry * z * z;

  /* thermal asperities */
  for (i = 0; i < chan->asperities; i++) {
    const chan_event *a = &chan->asperity[i];
    if (t >= a->position)
      z += a->level * exp(-(t - a->position) / (double)a->length);
  }
  return z;
}

/* Object life */

crz_chan *crz_chan_new(const crz_chan_param *param, int track_bits, int lanes, uint64_t seed)
{
  crz_chan *chan = (crz_chan *)calloc(1, sizeof(crz_chan));

  if (chan == NULL)
    return NULL;
  chan->track_bits = track_bits;
  chan->lanes = lanes;
  chan->x = (uint8_t *)calloc((size_t)track_bits, 1);
  chan->precomp = (uint8_t *)calloc((size_t)track_bits, 1);
  chan->shift = (float *)calloc((size_t)track_bits, sizeof(float));
  chan->widen = (float *)calloc((size_t)track_bits, sizeof(float));
  chan->instant = (double *)calloc(CHAN_INSTANTS, sizeof(double));
  if (!chan->x || !chan->precomp || !chan->shift || !chan->widen || !chan->instant) {
    crz_chan_free(chan);
    return NULL;
  }
  chan->param = *param;
  derive(chan);
  crz_rng_seed(&chan->write_rng, seed * 2 + 1);
  crz_rng_seed(&chan->read_rng, seed * 2 + 2);
  crz_chan_read_begin_ptr(chan, 0.0);
  return chan;
}

void crz_chan_free(crz_chan *chan)
{
  if (chan == NULL)
    return;
  free(chan->x);
  free(chan->precomp);
  free(chan->shift);
  free(chan->widen);
  free(chan->instant);
  free(chan);
}

void crz_chan_configure(crz_chan *chan, const crz_chan_param *param)
{
  chan->param = *param;
  derive(chan);
}

const crz_chan_param *crz_chan_get_param(const crz_chan *chan)
{
  return &chan->param;
}

double crz_chan_pw50_ptr(const crz_chan *chan)
{
  return chan->pw50;
}

double crz_chan_sigma_ptr(const crz_chan *chan)
{
  return chan->sigma_sample;
}

/* Writing */

int crz_chan_write_ptr(crz_chan *chan, int position, int count, const uint8_t *nrz,
                       const uint8_t *precomp)
{
  int written = 0;
  int i;

  for (i = 0; i < count; i++) {
    int k = position + i;
    if (k < 0 || k >= chan->track_bits)
      continue;
    chan->x[k] = nrz[i] & 1u;
    chan->precomp[k] = precomp ? (uint8_t)(precomp[i] & 7u) : 0;
    chan->shift[k] = (float)(chan->param.jitter_position * crz_rng_gauss(&chan->write_rng));
    chan->widen[k] = (float)(chan->param.jitter_width * crz_rng_gauss(&chan->write_rng));

    /* keep a transition physically narrower than nothing */
    if (chan->widen[k] < -0.5f)
      chan->widen[k] = -0.5f;
    written++;
  }
  return written;
}

int crz_chan_bit_ptr(const crz_chan *chan, int position)
{
  return bit_at(chan, position);
}

void crz_chan_erase_ptr(crz_chan *chan)
{
  memset(chan->x, 0, (size_t)chan->track_bits);
  memset(chan->precomp, 0, (size_t)chan->track_bits);
  memset(chan->shift, 0, sizeof(float) * (size_t)chan->track_bits);
  memset(chan->widen, 0, sizeof(float) * (size_t)chan->track_bits);
}

/* Defects */

int crz_chan_add_defect_ptr(crz_chan *chan, int position, int length, double depth)
{
  chan_event *d;

  if (chan->defects >= CHAN_EVENTS)
    return -1;
  d = &chan->defect[chan->defects++];
  d->position = position;
  d->length = length;
  d->level = depth;
  return 0;
}

int crz_chan_add_asperity_ptr(crz_chan *chan, int position, double amplitude, int decay_bits)
{
  chan_event *a;

  if (chan->asperities >= CHAN_EVENTS || decay_bits <= 0)
    return -1;
  a = &chan->asperity[chan->asperities++];
  a->position = position;
  a->length = decay_bits;
  a->level = amplitude;
  return 0;
}

void crz_chan_clear_events_ptr(crz_chan *chan)
{
  chan->defects = 0;
  chan->asperities = 0;
}

/* AFE */

void crz_chan_read_begin_ptr(crz_chan *chan, double position)
{
  chan->base = position;
  chan->samples = 0;
  chan->phase = 0.0;
  chan->last_phase_code = -1;
  for (int i = 0; i < CRZ_CHAN_CODE_LATENCY; i++) {
    chan->pending_gain[i] = CRZ_CHAN_GAIN_NOMINAL;
    chan->pending_phase[i] = 0;
  }
}

double crz_chan_noise_ptr(crz_chan *chan)
{
  if (chan->sigma_sample == 0.0)
    return 0.0;
  return chan->sigma_sample * crz_rng_gauss(&chan->read_rng);
}

double crz_chan_sample_time_ptr(const crz_chan *chan, long sample, double phase)
{
  return chan->base + (double)sample * (1.0 + chan->param.ppm * 1e-6) + 0.5 +
         chan->param.read_offset + phase / 128.0;
}

/* Unwrapped phase, in codes, that a clock with this applied code will use */
static double unwrap_phase(const crz_chan *chan, int applied_phase)
{
  int delta;

  if (chan->last_phase_code < 0)
    return applied_phase;
  delta = ((applied_phase - chan->last_phase_code + 64) & 127) - 64;
  return chan->phase + delta;
}

double crz_chan_next_instant_ptr(const crz_chan *chan)
{
  return crz_chan_sample_time_ptr(chan, chan->samples, unwrap_phase(chan, chan->pending_phase[0]));
}

long crz_chan_samples_ptr(const crz_chan *chan)
{
  return chan->samples;
}

double crz_chan_instant_ptr(const crz_chan *chan, long sample)
{
  if (sample < 0 || sample >= chan->samples || sample < chan->samples - CHAN_INSTANTS)
    return NAN;
  return chan->instant[sample & (CHAN_INSTANTS - 1)];
}

double crz_chan_timing_error(double instant)
{
  return instant - floor(instant) - 0.5;
}

int crz_chan_quantize(double value)
{
  long code = lround(value);

  if (code > 31)
    return 31;
  if (code < -32)
    return -32;
  return (int)code;
}

void crz_chan_clock_ptr(crz_chan *chan, int gain_code, int phase_code, double *analog,
                        int8_t *adc)
{
  int applied_gain = chan->pending_gain[0];
  int applied_phase = chan->pending_phase[0];
  double gain;
  int i;

  /* unwrap the applied phase code, so 127 to 0 is one step later */
  chan->phase = unwrap_phase(chan, applied_phase);
  chan->last_phase_code = applied_phase;

  gain = pow(10.0, ((applied_gain - CRZ_CHAN_GAIN_NOMINAL) * 0.1 +
                    chan->param.gain_error_db) / 20.0);

  /* sample, scale and quantize every lane */
  for (i = 0; i < chan->lanes; i++) {
    double t = crz_chan_sample_time_ptr(chan, chan->samples + i, chan->phase);
    double v = crz_chan_analog_ptr(chan, t) + crz_chan_noise_ptr(chan);

    chan->instant[(chan->samples + i) & (CHAN_INSTANTS - 1)] = t;
    v *= gain * chan->param.adc_scale;
    if (analog)
      analog[i] = v;
    if (adc)
      adc[i] = (int8_t)crz_chan_quantize(v);
  }
  chan->samples += chan->lanes;

  /* queue this clock's codes for the samples two clocks later */
  for (i = 0; i + 1 < CRZ_CHAN_CODE_LATENCY; i++) {
    chan->pending_gain[i] = chan->pending_gain[i + 1];
    chan->pending_phase[i] = chan->pending_phase[i + 1];
  }
  chan->pending_gain[CRZ_CHAN_CODE_LATENCY - 1] = gain_code & 255;
  chan->pending_phase[CRZ_CHAN_CODE_LATENCY - 1] = phase_code & 127;
}

/* Handle layer for DPI */

int crz_chan_open(int track_bits, int lanes, int seed)
{
  crz_chan_param param;
  int h;

  crz_chan_default(&param);
  for (h = 0; h < CHAN_HANDLES; h++) {
    if (handle_table[h] == NULL) {
      handle_table[h] = crz_chan_new(&param, track_bits, lanes, (uint64_t)(uint32_t)seed);
      return handle_table[h] ? h : -1;
    }
  }
  return -1;
}

crz_chan *crz_chan_handle(int h)
{
  if (h < 0 || h >= CHAN_HANDLES)
    return NULL;
  return handle_table[h];
}

void crz_chan_close(int h)
{
  crz_chan *chan = crz_chan_handle(h);

  if (chan == NULL)
    return;
  crz_chan_free(chan);
  handle_table[h] = NULL;
}

int crz_chan_set(int h, const char *name, double value)
{
  crz_chan *chan = crz_chan_handle(h);
  crz_chan_param *p;

  if (chan == NULL)
    return -1;
  p = &chan->param;
  if (!strcmp(name, "user_density"))
    p->user_density = value;
  else if (!strcmp(name, "shape"))
    p->shape = (int)value;
  else if (!strcmp(name, "mr_ratio"))
    p->mr_ratio = value;
  else if (!strcmp(name, "snr_db"))
    p->snr_db = value;
  else if (!strcmp(name, "jitter_position"))
    p->jitter_position = value;
  else if (!strcmp(name, "jitter_width"))
    p->jitter_width = value;
  else if (!strcmp(name, "nlts1"))
    p->nlts1 = value;
  else if (!strcmp(name, "nlts2"))
    p->nlts2 = value;
  else if (!strcmp(name, "partial_erasure"))
    p->partial_erasure = value;
  else if (!strcmp(name, "mr_asymmetry"))
    p->mr_asymmetry = value;
  else if (!strcmp(name, "ppm"))
    p->ppm = value;
  else if (!strcmp(name, "gain_error_db"))
    p->gain_error_db = value;
  else if (!strcmp(name, "adc_scale"))
    p->adc_scale = value;
  else if (!strcmp(name, "read_offset"))
    p->read_offset = value;
  else if (!strcmp(name, "noise_rms"))
    p->noise_rms = value;
  else
    return -1;
  derive(chan);
  return 0;
}

int crz_chan_write(int h, int position, int count, const uint8_t *nrz, const uint8_t *precomp)
{
  crz_chan *chan = crz_chan_handle(h);

  return chan ? crz_chan_write_ptr(chan, position, count, nrz, precomp) : -1;
}

int crz_chan_bit(int h, int position)
{
  crz_chan *chan = crz_chan_handle(h);

  return chan ? crz_chan_bit_ptr(chan, position) : -1;
}

int crz_chan_add_defect(int h, int position, int length, double depth)
{
  crz_chan *chan = crz_chan_handle(h);

  return chan ? crz_chan_add_defect_ptr(chan, position, length, depth) : -1;
}

int crz_chan_add_asperity(int h, int position, double amplitude, int decay_bits)
{
  crz_chan *chan = crz_chan_handle(h);

  return chan ? crz_chan_add_asperity_ptr(chan, position, amplitude, decay_bits) : -1;
}

void crz_chan_clear_events(int h)
{
  crz_chan *chan = crz_chan_handle(h);

  if (chan)
    crz_chan_clear_events_ptr(chan);
}

void crz_chan_read_begin(int h, double position)
{
  crz_chan *chan = crz_chan_handle(h);

  if (chan)
    crz_chan_read_begin_ptr(chan, position);
}

void crz_chan_clock(int h, int gain_code, int phase_code, int8_t *adc)
{
  crz_chan *chan = crz_chan_handle(h);

  if (chan)
    crz_chan_clock_ptr(chan, gain_code, phase_code, NULL, adc);
}

double crz_chan_analog(int h, double position)
{
  crz_chan *chan = crz_chan_handle(h);

  return chan ? crz_chan_analog_ptr(chan, position) : 0.0;
}

double crz_chan_noise(int h)
{
  crz_chan *chan = crz_chan_handle(h);

  return chan ? crz_chan_noise_ptr(chan) : 0.0;
}

void crz_chan_instants(int h, double *instant)
{
  crz_chan *chan = crz_chan_handle(h);
  int i;

  for (i = 0; i < CRZ_MAX_LANES; i++)
    instant[i] = NAN;
  if (chan == NULL)
    return;
  for (i = 0; i < chan->lanes && i < CRZ_MAX_LANES; i++)
    instant[i] = crz_chan_instant_ptr(chan, chan->samples - chan->lanes + i);
}

double crz_chan_next_instant(int h)
{
  crz_chan *chan = crz_chan_handle(h);

  return chan ? crz_chan_next_instant_ptr(chan) : NAN;
}

double crz_chan_pw50(int h)
{
  crz_chan *chan = crz_chan_handle(h);

  return chan ? chan->pw50 : 0.0;
}
