/* LDPC syndrome, reference encoder and layered min-sum decoder model */

#include <stdlib.h>
#include <string.h>

#include "crz_model_read.h"
#include "crz_ldpc_code.h"

#define P0_SHIFT 177

static void rotate_xor(uint8_t *acc, const uint8_t *block, int shift)
{
  int i;

  for (i = 0; i < CRZ_LDPC_Z; i++)
    acc[i] ^= block[(i + shift) % CRZ_LDPC_Z];
}

int crz_model_ldpc_syndrome_weight(const uint8_t codeword[CRZ_LDPC_N])
{
  uint8_t check[CRZ_LDPC_Z];
  int weight = 0;
  int r;
  int c;
  int i;

  for (r = 0; r < CRZ_LDPC_ROWS; r++) {
    memset(check, 0, sizeof(check));
    for (c = 0; c < CRZ_LDPC_COLS; c++)
      if (crz_ldpc_shift[r][c] >= 0)
        rotate_xor(check, codeword + CRZ_LDPC_Z * c, crz_ldpc_shift[r][c]);
    for (i = 0; i < CRZ_LDPC_Z; i++)
      weight += check[i] & 1u;
  }
  return weight;
}

void crz_model_ldpc_encode_ref(uint8_t codeword[CRZ_LDPC_N])
{
  uint8_t syndrome[CRZ_LDPC_ROWS][CRZ_LDPC_Z];
  uint8_t *parity = codeword + CRZ_LDPC_K;
  uint8_t rotated[CRZ_LDPC_Z];
  int r;
  int c;
  int j;
  int i;

  /* information syndromes */
  memset(syndrome, 0, sizeof(syndrome));
  for (r = 0; r < CRZ_LDPC_ROWS; r++)
    for (c = 0; c < CRZ_LDPC_INFO_COLS; c++)
      if (crz_ldpc_shift[r][c] >= 0)
        rotate_xor(syndrome[r], codeword + CRZ_LDPC_Z * c, crz_ldpc_shift[r][c]);

  /* parity blocks in the staircase order */
  memset(parity, 0, CRZ_LDPC_PARITY);
  for (r = 0; r < CRZ_LDPC_ROWS; r++)
    for (i = 0; i < CRZ_LDPC_Z; i++)
      parity[i] ^= syndrome[r][i];
  memset(rotated, 0, sizeof(rotated));
  rotate_xor(rotated, parity, P0_SHIFT);
  for (i = 0; i < CRZ_LDPC_Z; i++)
    parity[CRZ_LDPC_Z + i] = (uint8_t)(syndrome[0][i] ^ rotated[i]);
  for (j = 1; j <= 13; j++) {
    for (i = 0; i < CRZ_LDPC_Z; i++) {
      uint8_t bit = (uint8_t)(syndrome[j][i] ^ parity[CRZ_LDPC_Z * j + i]);
      if (j == 7)
        bit ^= parity[i];
      parity[CRZ_LDPC_Z * (j + 1) + i] = bit;
    }
  }
}

/*
 * The decoder page does not give the message widths yet. This model takes 8-bit APP values,
 * 6-bit check messages, a factor of 0.75 as m - (m >> 2), channel LLR +31 on the shortened
 * bits, a syndrome check before every iteration and a hard decision of 1 for APP below 0.
 */
#define APP_MAX 127
#define MSG_MAX 31

static int hard_decision(int app)
{
  return app < 0;
}

static int syndrome_zero(const int16_t *app)
{
  uint8_t *bits = (uint8_t *)malloc(CRZ_LDPC_N);
  int j;
  int weight;

  for (j = 0; j < CRZ_LDPC_N; j++)
    bits[j] = (uint8_t)hard_decision(app[j]);
  weight = crz_model_ldpc_syndrome_weight(bits);
  free(bits);
  return weight == 0;
}

static int normalize(int magnitude)
{
  return magnitude - (magnitude >> 2);
}

void crz_model_ldpc_decode(const int8_t llr[CRZ_LDPC_N], int cap, int second, uint8_t decision[CRZ_LDPC_N],
                           int8_t ext[CRZ_LDPC_N], crz_ldpc_result *result)
{
  int16_t *app = (int16_t *)malloc(sizeof(int16_t) * CRZ_LDPC_N);
  int8_t *message = (int8_t *)calloc((size_t)CRZ_LDPC_EDGES * CRZ_LDPC_Z, 1);
  int16_t q[32];
  int iteration = 0;
  int layer;
  int j;

  (void)second;

  /* channel LLRs, shortened bits known */
  for (j = 0; j < CRZ_LDPC_N; j++)
    app[j] = (int16_t)(j < CRZ_LDPC_SHORTEN ? MSG_MAX : crz_model_sat_llr(llr[j]));

  while (!syndrome_zero(app) && iteration < cap) {
    int edge = 0;

    for (layer = 0; layer < CRZ_LDPC_ROWS; layer++) {
      int row = crz_ldpc_layer_row[layer];
      int first = edge;
      int degree = 0;
      int i;
      int e;

      while (edge < CRZ_LDPC_EDGES && crz_ldpc_edge_row[edge] == row) {
        edge++;
        degree++;
      }

      /* one check of the layer at a time */
      for (i = 0; i < CRZ_LDPC_Z; i++) {
        int min1 = MSG_MAX + 1;
        int min2 = MSG_MAX + 1;
        int min_index = 0;
        int sign = 0;

        for (e = 0; e < degree; e++) {
          int col = crz_ldpc_edge_col[first + e];
          int bit = CRZ_LDPC_Z * col + (i + crz_ldpc_edge_shift[first + e]) % CRZ_LDPC_Z;
          int value = app[bit] - message[(first + e) * CRZ_LDPC_Z + i];
          int magnitude;

          value = crz_model_clamp(value, -APP_MAX, APP_MAX);
          q[e] = (int16_t)value;
          magnitude = value < 0 ? -value : value;
          if (magnitude > MSG_MAX)
            magnitude = MSG_MAX;
          sign ^= value < 0;
          if (magnitude < min1) {
            min2 = min1;
            min1 = magnitude;
            min_index = e;
          } else if (magnitude < min2) {
            min2 = magnitude;
          }
        }
        for (e = 0; e < degree; e++) {
          int col = crz_ldpc_edge_col[first + e];
          int bit = CRZ_LDPC_Z * col + (i + crz_ldpc_edge_shift[first + e]) % CRZ_LDPC_Z;
          int magnitude = normalize(e == min_index ? min2 : min1);
          int negative = sign ^ (q[e] < 0);
          int value = negative ? -magnitude : magnitude;

          message[(first + e) * CRZ_LDPC_Z + i] = (int8_t)value;
          app[bit] = (int16_t)crz_model_clamp(q[e] + value, -APP_MAX, APP_MAX);
        }
      }
    }
    iteration++;
  }

  /* decisions, corrections and extrinsic */
  result->iterations = iteration;
  result->syndrome_ok = syndrome_zero(app);
  result->corrected_bits = 0;
  for (j = 0; j < CRZ_LDPC_N; j++) {
    int channel = j < CRZ_LDPC_SHORTEN ? MSG_MAX : crz_model_sat_llr(llr[j]);
    decision[j] = (uint8_t)hard_decision(app[j]);
    if (decision[j] != (channel < 0))
      result->corrected_bits++;
    if (ext != 0)
      ext[j] = (int8_t)crz_model_sat_llr(app[j] - channel);
  }
  free(app);
  free(message);
}
