/* NP-SOVA soft detector model */

#include <string.h>

#include "crz_model_read.h"

#define SD_STATES 16
#define SD_BRANCHES 32
#define SD_HISTORY 21
#define SD_RELIABILITY_MAX 63
#define SD_FORCED_METRIC 4095
#define SD_MARK_B_TAIL_CODE 0x7B0352u

/* Floor of value / 2^shift, independent of the compiler's signed shift */
static int floor_shift(int value, int shift)
{
  if (value >= 0)
    return value >> shift;
  return -((-value + (1 << shift) - 1) >> shift);
}

static int ideal_level(const crz_sd_param *param, int x0, int x1, int x2)
{
  return 16 * (param->g[0] * (2 * x0 - 1) + param->g[1] * (2 * x1 - 1) + param->g[2] * (2 * x2 - 1));
}

static int apriori_shift(const crz_sd_param *param)
{
  return param->llr_shift > 7 ? 7 : param->llr_shift;
}

/* Wrapped 16-bit comparison: a is below b */
static int metric_below(uint16_t a, uint16_t b)
{
  return (uint16_t)(a - b) >= 0x8000u;
}

static int window_payload(int window)
{
  return window == CRZ_SD_WINDOWS - 1 ? CRZ_DATA_BITS - CRZ_SD_PAYLOAD * (CRZ_SD_WINDOWS - 1)
                                      : CRZ_SD_PAYLOAD;
}

/* A-priori LLRs apply at data positions only */
static int data_position(int window, int t)
{
  if (window == 0)
    return t >= CRZ_SD_WARMUP;
  if (window == CRZ_SD_WINDOWS - 1)
    return t < CRZ_SD_WARMUP + window_payload(window);
  return 1;
}

static int apriori_at(int window, int t, const int8_t *apriori)
{
  if (apriori == 0 || !data_position(window, t))
    return 0;
  return crz_model_sat_llr(apriori[t]);
}

int crz_model_sova_window_length(int window)
{
  return CRZ_SD_WARMUP + window_payload(window) + CRZ_SD_TAIL;
}

int crz_model_sova_window_payload(int window)
{
  return window_payload(window);
}

int crz_model_sova_branch_metric(int window, int t, int branch, const int8_t *y, const uint8_t *erase,
                                 const int8_t *apriori, const crz_sd_param *param)
{
  const crz_sd_np_entry *entry;
  int x[5];
  int e0;
  int e1 = 0;
  int e2 = 0;
  int pattern;
  int pred;
  int v;
  int m;
  int u;
  int c;
  int llr;
  int k = apriori_shift(param);
  int n = crz_model_sova_window_length(window);
  int level;
  int i;

  /* bits x(t) .. x(t-4) of the branch */
  for (i = 0; i < 5; i++)
    x[i] = (branch >> (4 - i)) & 1;
  c = x[0] ^ x[1];

  /* force branches that disagree with known bits */
  if (window == 0 && t < CRZ_SD_WARMUP) {
    if (c != (int)((SD_MARK_B_TAIL_CODE >> (23 - t)) & 1u))
      return SD_FORCED_METRIC;
  }
  if (window == CRZ_SD_WINDOWS - 1 && t >= n - CRZ_SD_TAIL) {
    if (c != ((t - (n - CRZ_SD_TAIL)) & 1))
      return SD_FORCED_METRIC;
  }

  /* noise-predictive metric */
  pattern = 4 * x[0] + 2 * x[1] + x[2];
  entry = &param->np[pattern];
  if (erase[t]) {
    m = 0;
  } else {
    e0 = y[t] - ideal_level(param, x[0], x[1], x[2]);
    if (t >= 1 && !erase[t - 1])
      e1 = y[t - 1] - ideal_level(param, x[1], x[2], x[3]);
    if (t >= 2 && !erase[t - 2])
      e2 = y[t - 2] - ideal_level(param, x[2], x[3], x[4]);
    pred = floor_shift(entry->taps[0] * e1 + entry->taps[1] * e2 + 64, 7);
    v = crz_model_clamp(e0 - pred, -255, 255);
    level = (v * v * (int)entry->weight) >> 10;
    m = (level > 1023 ? 1023 : level) + entry->bias;
  }

  /* a-priori term on the code bit */
  llr = apriori_at(window, t, apriori);
  if (c)
    u = (llr > 0 ? llr : 0) << k;
  else
    u = (llr < 0 ? -llr : 0) << k;
  return m + u;
}

void crz_model_sova_window(int window, const int8_t *y, const uint8_t *erase, const int8_t *apriori,
                           const crz_sd_param *param, int8_t *llr, uint8_t *decision)
{
  static uint16_t bm[2][SD_BRANCHES];
  uint16_t metric[SD_STATES];
  uint16_t next_metric[SD_STATES];
  uint8_t hist_bit[SD_STATES][SD_HISTORY];
  uint8_t hist_rel[SD_STATES][SD_HISTORY];
  uint8_t next_bit[SD_STATES][SD_HISTORY];
  uint8_t next_rel[SD_STATES][SD_HISTORY];
  uint8_t survivor[SD_STATES];
  int n = crz_model_sova_window_length(window);
  int payload = window_payload(window);
  int k = apriori_shift(param);
  int step;
  int s;
  int q;
  int i;
  int b;

  memset(metric, 0, sizeof(metric));
  memset(hist_bit, 0, sizeof(hist_bit));
  memset(hist_rel, 0, sizeof(hist_rel));

  for (step = 0; step < n / 2; step++) {
    int best;

    /* branch metrics of both bits */
    for (i = 0; i < 2; i++)
      for (b = 0; b < SD_BRANCHES; b++)
        bm[i][b] = (uint16_t)crz_model_sova_branch_metric(window, 2 * step + i, b, y, erase, apriori, param);

    /* add-compare-select and reliability update */
    for (s = 0; s < SD_STATES; s++) {
      uint16_t cand[4];
      uint8_t delta[4];
      int winner = 0;

      for (q = 0; q < 4; q++) {
        int from = 4 * (s & 3) + q;
        int b0 = 16 * ((s >> 2) & 1) + from;
        int b1 = 16 * ((s >> 3) & 1) + (b0 >> 1);
        cand[q] = (uint16_t)(metric[from] + bm[0][b0] + bm[1][b1]);
      }
      for (q = 1; q < 4; q++)
        if (metric_below(cand[q], cand[winner]))
          winner = q;
      for (q = 0; q < 4; q++) {
        int distance = (uint16_t)(cand[q] - cand[winner]) >> k;
        delta[q] = (uint8_t)(distance > SD_RELIABILITY_MAX ? SD_RELIABILITY_MAX : distance);
      }
      next_metric[s] = cand[winner];
      survivor[s] = (uint8_t)winner;

      for (i = 0; i < SD_HISTORY; i++) {
        int winner_bit;
        int reliability;

        if (i == 0)
          winner_bit = (s & 1) ^ (winner >> 1);
        else if (i == 1)
          winner_bit = (winner >> 1) ^ (winner & 1);
        else
          winner_bit = hist_bit[4 * (s & 3) + winner][i - 2];
        reliability = i < 2 ? SD_RELIABILITY_MAX : hist_rel[4 * (s & 3) + winner][i - 2];

        for (q = 0; q < 4; q++) {
          int bit;

          if (q == winner)
            continue;
          if (i == 0)
            bit = (s & 1) ^ (q >> 1);
          else if (i == 1)
            bit = (q >> 1) ^ (q & 1);
          else
            bit = hist_bit[4 * (s & 3) + q][i - 2];
          if (bit != winner_bit && delta[q] < reliability)
            reliability = delta[q];
        }
        next_bit[s][i] = (uint8_t)winner_bit;
        next_rel[s][i] = (uint8_t)reliability;
      }
    }

    /* release the oldest pair of the best state */
    best = 0;
    for (s = 1; s < SD_STATES; s++)
      if (metric_below(next_metric[s], next_metric[best]))
        best = s;
    {
      int from = 4 * (best & 3) + survivor[best];
      int position;

      for (i = 0; i < 2; i++) {
        position = 2 * step - 24 + i;
        if (position >= CRZ_SD_WARMUP && position < CRZ_SD_WARMUP + payload) {
          int h = hist_bit[from][SD_HISTORY - 1 - i];
          int r = hist_rel[from][SD_HISTORY - 1 - i];
          int a = apriori_at(window, position, apriori);
          int out = erase[position] ? 0 : crz_model_sat_llr((1 - 2 * h) * r - a);

          llr[position - CRZ_SD_WARMUP] = (int8_t)out;
          if (decision != 0)
            decision[position - CRZ_SD_WARMUP] = (uint8_t)h;
        }
      }
    }

    memcpy(metric, next_metric, sizeof(metric));
    memcpy(hist_bit, next_bit, sizeof(hist_bit));
    memcpy(hist_rel, next_rel, sizeof(hist_rel));
  }
}

void crz_model_sova_sector(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                           const int8_t *apriori, const crz_sd_param *param, int8_t llr[CRZ_DATA_BITS])
{
  int window;
  int start;

  for (window = 0; window < CRZ_SD_WINDOWS; window++) {
    start = CRZ_SD_PAYLOAD * window;
    crz_model_sova_window(window, y + start, erase + start, apriori != 0 ? apriori + start : 0, param,
                          llr + start, 0);
  }
}

void crz_model_sd_param_unpack(const uint8_t image[CRZ_SD_PARAM_BYTES], crz_sd_param *param)
{
  int p;

  for (p = 0; p < CRZ_TARGET_TAPS; p++)
    param->g[p] = (int8_t)image[p];
  for (p = 0; p < CRZ_SD_PATTERNS; p++) {
    param->np[p].taps[0] = (int8_t)image[3 + 4 * p];
    param->np[p].taps[1] = (int8_t)image[4 + 4 * p];
    param->np[p].weight = image[5 + 4 * p];
    param->np[p].bias = image[6 + 4 * p];
  }
  param->llr_shift = image[3 + 4 * CRZ_SD_PATTERNS] & 15u;
}

void crz_model_sova_sector_image(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                                 const int8_t apriori[CRZ_FRAME_BITS], int replay,
                                 const uint8_t image[CRZ_SD_PARAM_BYTES], int8_t llr[CRZ_DATA_BITS])
{
  crz_sd_param param;

  crz_model_sd_param_unpack(image, &param);
  crz_model_sova_sector(y, erase, replay ? apriori : 0, &param, llr);
}

void crz_model_sova_window_image(int window, const int8_t y[CRZ_SD_SPAN], const uint8_t erase[CRZ_SD_SPAN],
                                 const int8_t apriori[CRZ_SD_SPAN], int replay,
                                 const uint8_t image[CRZ_SD_PARAM_BYTES], int8_t llr[CRZ_SD_PAYLOAD])
{
  crz_sd_param param;

  crz_model_sd_param_unpack(image, &param);
  crz_model_sova_window(window, y, erase, replay ? apriori : 0, &param, llr, 0);
}
