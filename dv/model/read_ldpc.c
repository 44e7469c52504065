/* LDPC syndrome, reference encoder and layered min-sum decoder model */

#include <stdlib.h>
#include <string.h>

#include "crz_model_read.h"
#include "crz_ldpc_code.h"

#define P0_SHIFT 177

/* Shift of a base-matrix block, taken modulo the lifting size */
static int block_shift(int shift)
{
  return shift % crz_model_ldpc_z();
}

static void rotate_xor(uint8_t *acc, const uint8_t *block, int shift)
{
  int lift = crz_model_ldpc_z();
  int i;

  for (i = 0; i < lift; i++)
    acc[i] ^= block[(i + block_shift(shift)) % lift];
}

int crz_model_ldpc_syndrome_weight(const uint8_t codeword[CRZ_LDPC_N])
{
  int lift = crz_model_ldpc_z();
  uint8_t check[CRZ_LDPC_Z];
  int weight = 0;
  int r;
  int c;
  int i;

  for (r = 0; r < CRZ_LDPC_ROWS; r++) {
    memset(check, 0, sizeof(check));
    for (c = 0; c < CRZ_LDPC_COLS; c++)
      if (crz_ldpc_shift[r][c] >= 0)
        rotate_xor(check, codeword + lift * c, crz_ldpc_shift[r][c]);
    for (i = 0; i < lift; i++)
      weight += check[i] & 1u;
  }
  return weight;
}

void crz_model_ldpc_encode_ref(uint8_t codeword[CRZ_LDPC_N])
{
  int lift = crz_model_ldpc_z();
  uint8_t syndrome[CRZ_LDPC_ROWS][CRZ_LDPC_Z];
  uint8_t *parity = codeword + CRZ_LDPC_INFO_COLS * lift;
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
        rotate_xor(syndrome[r], codeword + lift * c, crz_ldpc_shift[r][c]);

  /* parity blocks in the staircase order */
  memset(parity, 0, (size_t)CRZ_LDPC_ROWS * lift);
  for (r = 0; r < CRZ_LDPC_ROWS; r++)
    for (i = 0; i < lift; i++)
      parity[i] ^= syndrome[r][i];
  memset(rotated, 0, sizeof(rotated));
  rotate_xor(rotated, parity, P0_SHIFT);
  for (i = 0; i < lift; i++)
    parity[lift + i] = (uint8_t)(syndrome[0][i] ^ rotated[i]);
  for (j = 1; j <= 13; j++) {
    for (i = 0; i < lift; i++) {
      uint8_t bit = (uint8_t)(syndrome[j][i] ^ parity[lift * j + i]);
      if (j == 7)
        bit ^= parity[i];
      parity[lift * (j + 1) + i] = bit;
    }
  }
}

#define APP_MAX 127
#define Q_MAGNITUDE_MAX 63
#define MSG_MAX 31
#define MAX_DEGREE 32

typedef struct {
  uint8_t min1;
  uint8_t min2;
  uint8_t idx;
  uint8_t sign;
} check_state;

typedef struct {
  int count;
  int row[CRZ_LDPC_ROWS];
  int shift[CRZ_LDPC_ROWS];
} column_rows;

/* Rows of every block column, for the running syndrome */
static void column_table(column_rows *columns)
{
  int r;
  int c;

  for (c = 0; c < CRZ_LDPC_COLS; c++) {
    columns[c].count = 0;
    for (r = 0; r < CRZ_LDPC_ROWS; r++) {
      if (crz_ldpc_shift[r][c] >= 0) {
        columns[c].row[columns[c].count] = r;
        columns[c].shift[columns[c].count] = block_shift(crz_ldpc_shift[r][c]);
        columns[c].count++;
      }
    }
  }
}

static void flip_checks(const column_rows *columns, uint8_t *syndrome, int *unsatisfied, int bit)
{
  int lift = crz_model_ldpc_z();
  const column_rows *column = &columns[bit / lift];
  int position = bit % lift;
  int n;

  for (n = 0; n < column->count; n++) {
    int check = lift * column->row[n] + (position - column->shift[n] + lift) % lift;
    syndrome[check] ^= 1u;
    *unsatisfied += syndrome[check] ? 1 : -1;
  }
}

static int old_message(const check_state *state, int qsign, int k)
{
  int magnitude = k == state->idx ? state->min2 : state->min1;
  return (state->sign ^ qsign) ? -magnitude : magnitude;
}

static int normalize(int magnitude)
{
  int value = (3 * magnitude) >> 2;
  return value > MSG_MAX ? MSG_MAX : value;
}

void crz_model_ldpc_decode_layers(const int8_t llr[CRZ_LDPC_N], int cap, int max_layers,
                                  uint8_t decision[CRZ_LDPC_N], int8_t ext[CRZ_LDPC_N], crz_ldpc_result *result)
{
  int lift = crz_model_ldpc_z();
  static column_rows columns[CRZ_LDPC_COLS];
  int16_t *app = (int16_t *)malloc(sizeof(int16_t) * CRZ_LDPC_N);
  int8_t *channel = (int8_t *)malloc(CRZ_LDPC_N);
  uint8_t *syndrome = (uint8_t *)calloc(CRZ_LDPC_PARITY, 1);
  check_state *state = (check_state *)calloc((size_t)CRZ_LDPC_ROWS * lift, sizeof(check_state));
  uint8_t *qsign = (uint8_t *)calloc((size_t)CRZ_LDPC_EDGES * lift, 1);
  uint8_t visited[CRZ_LDPC_ROWS];
  int layer_first[CRZ_LDPC_ROWS];
  int layer_degree[CRZ_LDPC_ROWS];
  int unsatisfied = 0;
  int layers = 0;
  int limit;
  int edge = 0;
  int n = CRZ_LDPC_COLS * lift;
  int shorten = crz_model_ldpc_shorten();
  int layer;
  int j;

  column_table(columns);
  if (cap < 1)
    cap = 1;
  limit = CRZ_LDPC_ROWS * cap;
  if (max_layers >= 0 && max_layers < limit)
    limit = max_layers;

  /* layer boundaries in the edge table */
  for (layer = 0; layer < CRZ_LDPC_ROWS; layer++) {
    layer_first[layer] = edge;
    layer_degree[layer] = 0;
    while (edge < CRZ_LDPC_EDGES && crz_ldpc_edge_row[edge] == crz_ldpc_layer_row[layer]) {
      edge++;
      layer_degree[layer]++;
    }
  }
  memset(visited, 0, sizeof(visited));

  /* load the channel LLRs and the running syndrome */
  for (j = 0; j < n; j++) {
    channel[j] = (int8_t)(j < shorten ? MSG_MAX : crz_model_sat_llr(llr[j]));
    app[j] = (int16_t)(j < shorten ? APP_MAX : channel[j]);
    if (app[j] < 0)
      flip_checks(columns, syndrome, &unsatisfied, j);
  }

  while (layers < limit) {
    int index = layers % CRZ_LDPC_ROWS;
    int row = crz_ldpc_layer_row[index];
    int first = layer_first[index];
    int degree = layer_degree[index];
    int i;
    int k;

    for (i = 0; i < lift; i++) {
      check_state *check = &state[row * lift + i];
      int q[MAX_DEGREE];
      int bit[MAX_DEGREE];
      int m1 = 0;
      int m2 = Q_MAGNITUDE_MAX;
      int idx = 0;
      int sign = 0;

      /* variable-to-check messages and the minimum search */
      for (k = 0; k < degree; k++) {
        int e = first + k;
        int r_old = visited[index] ? old_message(check, qsign[e * lift + i], k) : 0;
        int m;

        bit[k] = lift * crz_ldpc_edge_col[e] + (i + block_shift(crz_ldpc_edge_shift[e])) % lift;
        q[k] = crz_model_clamp(app[bit[k]] - r_old, -APP_MAX, APP_MAX);
        m = q[k] < 0 ? -q[k] : q[k];
        if (m > Q_MAGNITUDE_MAX)
          m = Q_MAGNITUDE_MAX;
        sign ^= q[k] < 0;
        if (k == 0) {
          m1 = m;
        } else if (m < m1) {
          m2 = m1;
          m1 = m;
          idx = k;
        } else if (m < m2) {
          m2 = m;
        }
      }

      /* store the compressed state */
      check->min1 = (uint8_t)normalize(m1);
      check->min2 = (uint8_t)normalize(m2);
      check->idx = (uint8_t)idx;
      check->sign = (uint8_t)sign;
      for (k = 0; k < degree; k++)
        qsign[(first + k) * lift + i] = (uint8_t)(q[k] < 0);

      /* new messages and APP values */
      for (k = 0; k < degree; k++) {
        int before = app[bit[k]] < 0;
        int value = crz_model_clamp(q[k] + old_message(check, q[k] < 0, k), -APP_MAX, APP_MAX);

        if (bit[k] < shorten)
          value = APP_MAX;
        app[bit[k]] = (int16_t)value;
        if ((value < 0) != before)
          flip_checks(columns, syndrome, &unsatisfied, bit[k]);
      }
    }
    visited[index] = 1;
    layers++;

    /* early stop on the exact syndrome */
    if (layers >= CRZ_LDPC_ROWS && unsatisfied == 0)
      break;
  }

  /* decisions, corrections and extrinsic */
  result->layers = layers;
  result->iterations = (layers + CRZ_LDPC_ROWS - 1) / CRZ_LDPC_ROWS;
  result->syndrome_ok = layers >= CRZ_LDPC_ROWS && unsatisfied == 0;
  result->corrected_bits = 0;
  for (j = 0; j < n; j++) {
    decision[j] = (uint8_t)(app[j] < 0);
    if (decision[j] != (channel[j] < 0))
      result->corrected_bits++;
    if (ext != 0)
      ext[j] = (int8_t)crz_model_sat_llr(app[j] - channel[j]);
  }

  free(app);
  free(channel);
  free(syndrome);
  free(state);
  free(qsign);
}

void crz_model_ldpc_decode(const int8_t llr[CRZ_LDPC_N], int cap, int second, uint8_t decision[CRZ_LDPC_N],
                           int8_t ext[CRZ_LDPC_N], crz_ldpc_result *result)
{
  /* check messages start cleared on every job, so second changes nothing */
  (void)second;
  crz_model_ldpc_decode_layers(llr, cap, -1, decision, ext, result);
}

int crz_ldpc_decode_dpi(const int8_t llr[CRZ_LDPC_N], int cap, int max_layers, uint8_t decision[CRZ_LDPC_N],
                        int8_t ext[CRZ_LDPC_N], int32_t info[4])
{
  crz_ldpc_result result;

  crz_model_ldpc_decode_layers(llr, cap, max_layers, decision, ext, &result);
  info[0] = result.iterations;
  info[1] = result.syndrome_ok;
  info[2] = result.corrected_bits;
  info[3] = result.layers;
  return result.syndrome_ok;
}
