/* Equalizer taps and LMS adaptation */

#include <string.h>

#include "crz_model_read.h"

#define LMS_FIRST_BITS 160
#define LMS_COUNT_MAX 63
#define LMS_DEC_DELAY 8

static int ring_bit(long k)
{
  return (int)(((k % CRZ_LMS_RING) + CRZ_LMS_RING) % CRZ_LMS_RING);
}

static long floor_shift(long long value, int shift)
{
  long long divisor = 1LL << shift;
  long long q = value / divisor;

  if (value % divisor != 0 && value < 0)
    q--;
  return (long)q;
}

/* Held tap h of a bank, kept off the end taps so that both neighbours exist */
static int held_tap(const crz_live_bank *bank)
{
  int value = bank->held_tap & 15;

  if (value < 1)
    return 1;
  if (value > CRZ_EQ_TAPS - 2)
    return CRZ_EQ_TAPS - 2;
  return value;
}

static int tap_of(int32_t acc)
{
  return (int)floor_shift(acc, CRZ_EQ_ACC_SHIFT);
}

void crz_lms_fe(crz_lms *lms, const crz_live_cfg *cfg, const crz_live_lanes *fe, int lanes, long clock,
                int16_t readback[CRZ_EQ_TAPS], int16_t in_force[CRZ_EQ_TAPS])
{
  int start = fe->valid && fe->tag.start;
  int i;
  int j;

  /* readback shows the accumulators of this clock */
  for (j = 0; j < CRZ_EQ_TAPS; j++)
    readback[j] = (int16_t)tap_of(lms->acc[j]);

  /* sector clock count */
  if (start)
    lms->count = 0;
  else if (fe->valid && lms->count < LMS_COUNT_MAX)
    lms->count++;

  /* samples and usable bits as the filter sees them */
  for (i = 0; i < lanes; i++) {
    int k = ring_bit(clock * lanes + i);
    lms->sample[k] = (int16_t)(fe->valid ? fe->data[i] : 0);
    lms->usable[k] = (uint8_t)(fe->valid && !fe->erase[i] && lms->count >= LMS_FIRST_BITS / lanes);
  }

  /* factory load, which frozen retries skip */
  lms->start = (uint8_t)start;
  if (start && fe->tag.retry != CRZ_RETRY_FROZEN) {
    const crz_live_bank *bank = &cfg->bank[fe->tag.bank & 1];
    for (j = 0; j < CRZ_EQ_TAPS; j++)
      lms->acc[j] = (int32_t)bank->eq_taps[j] * (1 << CRZ_EQ_ACC_SHIFT);
  }
  for (j = 0; j < CRZ_EQ_TAPS; j++)
    in_force[j] = (int16_t)tap_of(lms->acc[j]);
}

/* Decision x(m - back) of lane i, reaching into the previous clock for lanes 0 and 1 */
static int decision(const crz_lms *lms, const crz_live_lanes *dec, int i, int back)
{
  if (i - back >= 0)
    return dec->x[i - back];
  if (dec->restart)
    return dec->x[0];
  return lms->previous_x[back - i - 1];
}

/* Gradient of one decision clock, projected off the amplitude vector, as the step it will apply */
static void gradient(crz_lms *lms, const crz_live_cfg *cfg, const crz_live_lanes *dec, int lanes, long clock,
                     int32_t step[CRZ_EQ_TAPS])
{
  const crz_live_bank *bank = &cfg->bank[dec->tag.bank & 1];
  const int8_t *g = bank->target;
  const int8_t *u = bank->eq_amp;
  long long grad[CRZ_EQ_TAPS];
  long long grad_pair;
  long long amp_pair;
  long long norm;
  long long along;
  int shift = bank->lms_shift & 15;
  int h = held_tap(bank);
  int q = 0;
  int i;
  int j;

  memset(grad, 0, sizeof(grad));
  for (i = 0; i < lanes; i++) {
    long m = (clock - LMS_DEC_DELAY) * lanes + i;
    int usable = dec->valid && dec->tag.retry != CRZ_RETRY_FROZEN;
    long error;
    long k;

    /* every sample of the lane's window must be usable */
    for (k = m - 6; k <= m + 3 && usable; k++)
      if (!lms->usable[ring_bit(k)])
        usable = 0;
    if (!usable)
      continue;

    error = dec->data[i] - 16 * (g[0] * (2 * decision(lms, dec, i, 0) - 1) +
                                 g[1] * (2 * decision(lms, dec, i, 1) - 1) +
                                 g[2] * (2 * decision(lms, dec, i, 2) - 1));
    for (j = 0; j < CRZ_EQ_TAPS; j++)
      grad[j] += (long long)error * lms->sample[ring_bit(m + 3 - j)];
  }

  /* projection terms N and S over the free taps and the pair */
  grad_pair = grad[h - 1] + grad[h + 1];
  amp_pair = (long long)u[h - 1] + u[h + 1];
  norm = amp_pair * amp_pair;
  along = amp_pair * grad_pair;
  for (j = 0; j < CRZ_EQ_TAPS; j++) {
    if (j >= h - 1 && j <= h + 1)
      continue;
    norm += 2LL * u[j] * u[j];
    along += 2LL * u[j] * grad[j];
  }
  if (norm == 0)
    norm = 1;
  while ((1LL << q) < norm)
    q++;

  /* projected steps, the held tap fixed and its neighbours sharing the pair step */
  for (j = 0; j < CRZ_EQ_TAPS; j++)
    step[j] = (int32_t)floor_shift(norm * grad[j] - (long long)u[j] * along, shift + q);
  step[h - 1] = (int32_t)floor_shift(norm * grad_pair - amp_pair * along, shift + q + 1);
  step[h] = 0;
  step[h + 1] = step[h - 1];

  /* keep lanes LANES-1 and LANES-2 for the next clock */
  lms->previous_x[0] = (uint8_t)(dec->valid ? dec->x[lanes - 1] : 0);
  lms->previous_x[1] = (uint8_t)(dec->valid ? dec->x[lanes - 2] : 0);
}

void crz_lms_dec(crz_lms *lms, const crz_live_cfg *cfg, const crz_live_lanes *dec, int lanes, long clock)
{
  int slot = (int)(((clock % CRZ_LMS_STAGES) + CRZ_LMS_STAGES) % CRZ_LMS_STAGES);
  int oldest = (int)((((clock - CRZ_LMS_LATENCY) % CRZ_LMS_STAGES) + CRZ_LMS_STAGES) % CRZ_LMS_STAGES);
  int j;

  /* apply the step of clock n-8 unless frozen or at a sector start */
  if (lms->step_valid[oldest] && cfg->eq_adapt && !lms->start) {
    for (j = 0; j < CRZ_EQ_TAPS; j++) {
      long long next = (long long)lms->acc[j] - lms->step[oldest][j];
      if (next < -(1LL << (CRZ_EQ_ACC_W - 1)))
        next = -(1LL << (CRZ_EQ_ACC_W - 1));
      if (next > (1LL << (CRZ_EQ_ACC_W - 1)) - 1)
        next = (1LL << (CRZ_EQ_ACC_W - 1)) - 1;
      lms->acc[j] = (int32_t)next;
    }
  }
  lms->step_valid[oldest] = 0;

  /* this clock's step; a sector start discards every step in flight */
  gradient(lms, cfg, dec, lanes, clock, lms->step[slot]);
  lms->step_valid[slot] = 1;
  if (lms->start)
    memset(lms->step_valid, 0, sizeof(lms->step_valid));
}
