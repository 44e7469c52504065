/* LDPC testbench reference: encoder, channel and layered min-sum decoder */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../model/crz_ldpc_code.h"

#ifdef __cplusplus
extern "C" {
#endif

#define Z_MAX CRZ_LDPC_Z
#define N_MAX (CRZ_LDPC_COLS * Z_MAX)
#define ROWS CRZ_LDPC_ROWS
#define COLS CRZ_LDPC_COLS
#define INFO_COLS CRZ_LDPC_INFO_COLS
#define APP_MAX 127
#define MAG_MAX 63
#define CHK_MAX 31
#define LLR_MAX 31
#define MAX_DEGREE 32

/* Lifting size, shortened bits and code length of the code under test */
static int lift = Z_MAX;
static int shortened = CRZ_LDPC_SHORTEN;
static int length = N_MAX;

static uint8_t code_bits[N_MAX];
static int8_t channel_llr[N_MAX];
static uint8_t ref_hd[N_MAX];
static int8_t ref_ext[N_MAX];
static int ref_iters;
static int ref_layers;
static int ref_ok;
static int ref_corrected;
static uint64_t rng_state[2];

/* Random numbers (xorshift128+ and Box-Muller) */
static uint64_t rng_next(void) {
  uint64_t a = rng_state[0];
  uint64_t b = rng_state[1];
  rng_state[0] = b;
  a ^= a << 23;
  rng_state[1] = a ^ b ^ (a >> 17) ^ (b >> 26);
  return rng_state[1] + b;
}

static double rng_uniform(void) { return ((rng_next() >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

static double rng_gauss(void) {
  double u1 = rng_uniform();
  double u2 = rng_uniform();
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

static void rng_seed(uint64_t seed) {
  rng_state[0] = seed * 0x9E3779B97F4A7C15ull + 1;
  rng_state[1] = seed ^ 0xD1B54A32D192ED03ull;
  for (int i = 0; i < 16; i++) rng_next();
}

/* Take a reduced code: the same base matrix with every shift modulo z */
int tb_ldpc_set_z(int z) {
  if (z < 8 || z > Z_MAX || Z_MAX % z != 0) return -1;
  lift = z;
  shortened = CRZ_LDPC_SHORTEN * z / Z_MAX;
  length = COLS * z;
  return 0;
}

int tb_ldpc_shorten(void) { return shortened; }

static int rot_index(int i, int s) { return (i + s % lift) % lift; }

/* Encode by the documented rule */
static void encode(uint8_t *word) {
  static uint8_t syndrome[ROWS][Z_MAX];
  static uint8_t parity[ROWS][Z_MAX];
  memset(syndrome, 0, sizeof syndrome);
  for (int r = 0; r < ROWS; r++)
    for (int c = 0; c < INFO_COLS; c++) {
      int s = crz_ldpc_shift[r][c];
      if (s < 0) continue;
      for (int i = 0; i < lift; i++) syndrome[r][i] ^= word[c * lift + rot_index(i, s)];
    }
  int x = crz_ldpc_shift[0][INFO_COLS];
  for (int i = 0; i < lift; i++) {
    uint8_t sum = 0;
    for (int r = 0; r < ROWS; r++) sum ^= syndrome[r][i];
    parity[0][i] = sum;
  }
  for (int i = 0; i < lift; i++) parity[1][i] = syndrome[0][i] ^ parity[0][rot_index(i, x)];
  for (int j = 1; j < ROWS - 1; j++)
    for (int i = 0; i < lift; i++) {
      parity[j + 1][i] = syndrome[j][i] ^ parity[j][i];
      if (j == 7) parity[j + 1][i] ^= parity[0][i];
    }
  for (int j = 0; j < ROWS; j++)
    for (int i = 0; i < lift; i++) word[(INFO_COLS + j) * lift + i] = parity[j][i];
}

/* Syndrome weight of a word under the expanded matrix */
static int syndrome_weight(const uint8_t *word) {
  static uint8_t sum[ROWS][Z_MAX];
  memset(sum, 0, sizeof sum);
  for (int r = 0; r < ROWS; r++)
    for (int c = 0; c < COLS; c++) {
      int s = crz_ldpc_shift[r][c];
      if (s < 0) continue;
      for (int i = 0; i < lift; i++) sum[r][i] ^= word[c * lift + rot_index(i, s)];
    }
  int weight = 0;
  for (int r = 0; r < ROWS; r++)
    for (int i = 0; i < lift; i++) weight += sum[r][i];
  return weight;
}

static int clamp(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

/* Prepare a codeword and its channel LLRs.
 * kind 0: noiseless, 1: AWGN at snr_db (Eb/N0), 2: AWGN plus a 128-bit erasure at burst,
 * 3: random LLRs that are not near any codeword */
int tb_ldpc_prepare(int seed, int kind, double snr_db, int burst) {
  rng_seed((uint64_t)seed * 7919u + (uint64_t)kind * 104729u + (uint64_t)(snr_db * 100.0));
  memset(code_bits, 0, sizeof code_bits);
  for (int j = shortened; j < INFO_COLS * lift; j++) code_bits[j] = rng_next() & 1;
  encode(code_bits);
  double rate = 34850.0 / 38690.0;
  double sigma = sqrt(1.0 / (2.0 * rate * pow(10.0, snr_db / 10.0)));
  double scale = 8.0 / (sigma * sigma);
  for (int j = 0; j < length; j++) {
    double x = code_bits[j] ? -1.0 : 1.0;
    int llr;
    if (kind == 0) {
      llr = code_bits[j] ? -20 : 20;
    } else if (kind == 3) {
      llr = (int)(rng_next() % 41) - 20;
    } else {
      double y = x + sigma * rng_gauss();
      llr = clamp((int)lround(y * scale), -LLR_MAX, LLR_MAX);
    }
    if (kind == 2 && j >= burst && j < burst + 128) llr = 0;
    channel_llr[j] = (int8_t)llr;
  }
  return syndrome_weight(code_bits);
}

int tb_ldpc_llr(int j) { return channel_llr[j]; }
int tb_ldpc_code_bit(int j) { return code_bits[j]; }
void tb_ldpc_set_llr(int j, int value) { channel_llr[j] = (int8_t)value; }

/* Layered normalized min-sum, written from the decoder specification */
typedef struct {
  uint8_t min1, min2, idx, sign;
} check_state;

static int8_t app[N_MAX];
static check_state state[ROWS][Z_MAX];
static uint8_t qsign[CRZ_LDPC_EDGES][Z_MAX];
static uint8_t layer_valid[ROWS];

static int sat(int v, int m) { return clamp(v, -m, m); }
static int normalize(int m) {
  int r = (3 * m) >> 2;
  return r > CHK_MAX ? CHK_MAX : r;
}

static int hard_syndrome_zero(void) {
  static uint8_t word[N_MAX];
  for (int j = 0; j < length; j++) word[j] = app[j] < 0;
  return syndrome_weight(word) == 0;
}

/* Run at most max_layers layers (0 for no limit beyond the cap) */
void tb_ldpc_reference(int cap, int max_layers) {
  int first_edge[ROWS];
  int degree[ROWS];
  int e = 0;
  for (int l = 0; l < ROWS; l++) {
    first_edge[l] = e;
    degree[l] = 0;
    while (e < CRZ_LDPC_EDGES && crz_ldpc_edge_row[e] == crz_ldpc_layer_row[l]) {
      degree[l]++;
      e++;
    }
  }
  if (cap == 0) cap = 1;
  int limit = cap * ROWS;
  if (max_layers > 0 && max_layers < limit) limit = max_layers;
  for (int j = 0; j < length; j++) app[j] = j < shortened ? APP_MAX : channel_llr[j];
  memset(layer_valid, 0, sizeof layer_valid);
  int layers = 0;
  int ok = 0;
  while (layers < limit) {
    int l = layers % ROWS;
    int base = first_edge[l];
    int d = degree[l];
    for (int i = 0; i < lift; i++) {
      int q[MAX_DEGREE];
      int bit[MAX_DEGREE];
      check_state *st = &state[l][i];
      for (int k = 0; k < d; k++) {
        int c = crz_ldpc_edge_col[base + k];
        int s = crz_ldpc_edge_shift[base + k];
        bit[k] = c * lift + rot_index(i, s);
        int r_old = 0;
        if (layer_valid[l]) {
          int mag = (k == st->idx) ? st->min2 : st->min1;
          r_old = (st->sign ^ qsign[base + k][i]) ? -mag : mag;
        }
        q[k] = sat(app[bit[k]] - r_old, APP_MAX);
      }
      int min1 = MAG_MAX + 1, min2 = MAG_MAX, idx = 0, sign = 0;
      for (int k = 0; k < d; k++) {
        int m = q[k] < 0 ? -q[k] : q[k];
        if (m > MAG_MAX) m = MAG_MAX;
        if (k == 0) {
          min1 = m;
          min2 = MAG_MAX;
          idx = 0;
        } else if (m < min1) {
          min2 = min1;
          min1 = m;
          idx = k;
        } else if (m < min2) {
          min2 = m;
        }
        sign ^= q[k] < 0;
        qsign[base + k][i] = q[k] < 0;
      }
      st->min1 = (uint8_t)normalize(min1);
      st->min2 = (uint8_t)normalize(min2);
      st->idx = (uint8_t)idx;
      st->sign = (uint8_t)sign;
      for (int k = 0; k < d; k++) {
        int mag = (k == idx) ? st->min2 : st->min1;
        int r_new = (sign ^ (q[k] < 0)) ? -mag : mag;
        int value = sat(q[k] + r_new, APP_MAX);
        app[bit[k]] = (int8_t)(bit[k] < shortened ? APP_MAX : value);
      }
    }
    layer_valid[l] = 1;
    layers++;
    if (layers >= ROWS && hard_syndrome_zero()) {
      ok = 1;
      break;
    }
  }
  ref_layers = layers;
  ref_iters = (layers + ROWS - 1) / ROWS;
  ref_ok = ok;
  ref_corrected = 0;
  for (int j = 0; j < length; j++) {
    int channel = j < shortened ? LLR_MAX : channel_llr[j];
    ref_hd[j] = app[j] < 0;
    ref_ext[j] = (int8_t)sat(app[j] - channel, LLR_MAX);
    ref_corrected += ref_hd[j] != (channel < 0);
  }
}

int tb_ldpc_ref_hd(int j) { return ref_hd[j]; }
int tb_ldpc_ref_ext(int j) { return ref_ext[j]; }
int tb_ldpc_ref_iters(void) { return ref_iters; }
int tb_ldpc_ref_layers(void) { return ref_layers; }
int tb_ldpc_ref_ok(void) { return ref_ok; }
int tb_ldpc_ref_corrected(void) { return ref_corrected; }

/* Independent syndrome of the reference decisions */
int tb_ldpc_ref_syndrome_zero(void) { return syndrome_weight(ref_hd) == 0; }

#ifdef __cplusplus
}
#endif
