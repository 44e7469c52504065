/* Sector layout and position maps */

#include <string.h>

#include "crz_model_read.h"

static const uint32_t sync_mark_a = 0x31EE6C16u;
static const uint32_t sync_mark_b = 0xC27B0352u;

/* Lifting size in use, the product's unless a reduced code was selected */
static int lift = CRZ_LDPC_Z;

int crz_model_ldpc_set_z(int z)
{
  if (z < 8 || z > CRZ_LDPC_Z || CRZ_LDPC_Z % z != 0)
    return -1;
  lift = z;
  return 0;
}

int crz_model_ldpc_z(void)
{
  return lift;
}

int crz_model_ldpc_shorten(void)
{
  return CRZ_LDPC_SHORTEN * lift / CRZ_LDPC_Z;
}

int crz_model_data_bits(void)
{
  return CRZ_LDPC_N / CRZ_LDPC_Z * crz_model_ldpc_z() - crz_model_ldpc_shorten();
}

int crz_model_data_to_codeword(int d)
{
  int shorten = crz_model_ldpc_shorten();
  int blocks = CRZ_BLOCKS * lift / CRZ_LDPC_Z;
  int block;
  int offset;
  int slot;
  int r;
  int m;

  if (d < 0 || d >= crz_model_data_bits())
    return -1;

  /* modulation code after the last block, whole codewords at 256 and a few bits below */
  if (d >= blocks * CRZ_BLOCK_BITS)
    return shorten + blocks * CRZ_BLOCK_CODEWORDS * CRZ_MOD_OUT_W + d - blocks * CRZ_BLOCK_BITS;

  /* codeword or parity group inside a block */
  block = d / CRZ_BLOCK_BITS;
  offset = d % CRZ_BLOCK_BITS;
  slot = offset / (CRZ_MOD_OUT_W + CRZ_PARITY_GROUP);
  r = offset % (CRZ_MOD_OUT_W + CRZ_PARITY_GROUP);
  if (r < CRZ_MOD_OUT_W) {
    m = block * CRZ_BLOCK_CODEWORDS + slot;
    return shorten + m * CRZ_MOD_OUT_W + r;
  }
  return CRZ_LDPC_K / CRZ_LDPC_Z * lift + 2 * ((CRZ_BLOCK_CODEWORDS - 1) * block + slot) +
         (r - CRZ_MOD_OUT_W);
}

void crz_model_codeword_map(int32_t codeword_to_data[CRZ_LDPC_N])
{
  int j;
  int d;

  for (j = 0; j < CRZ_LDPC_N; j++)
    codeword_to_data[j] = -1;
  for (d = 0; d < crz_model_data_bits(); d++)
    codeword_to_data[crz_model_data_to_codeword(d)] = d;
}

void crz_model_data_to_llr_buffer(const int8_t data_llr[CRZ_DATA_BITS], int8_t codeword_llr[CRZ_LDPC_N])
{
  int j;
  int d;

  /* read shortened bits as certain zeros */
  for (j = 0; j < crz_model_ldpc_shorten(); j++)
    codeword_llr[j] = CRZ_LLR_MAX;
  for (d = 0; d < crz_model_data_bits(); d++)
    codeword_llr[crz_model_data_to_codeword(d)] = data_llr[d];
}

void crz_model_codeword_to_data(const uint8_t codeword[CRZ_LDPC_N], uint8_t data[CRZ_DATA_BITS])
{
  int d;

  for (d = 0; d < crz_model_data_bits(); d++)
    data[d] = codeword[crz_model_data_to_codeword(d)] & 1u;
}

void crz_model_sector_code_bits(const uint8_t data[CRZ_DATA_BITS], uint8_t c[CRZ_SECTOR_BITS])
{
  int k;
  int pos;

  /* preamble, mark A, gap, mark B */
  for (k = 0; k < CRZ_PREAMBLE_BITS; k++)
    c[k] = (uint8_t)(k & 1);
  for (k = 0; k < CRZ_SYNC_BITS; k++)
    c[CRZ_SYNC_A_OFFSET + k] = (uint8_t)((sync_mark_a >> (31 - k)) & 1u);
  pos = CRZ_SYNC_A_OFFSET + CRZ_SYNC_BITS;
  for (k = 0; k < CRZ_GAP_BITS; k++)
    c[pos + k] = (uint8_t)(k & 1);
  for (k = 0; k < CRZ_SYNC_BITS; k++)
    c[CRZ_SYNC_B_OFFSET + k] = (uint8_t)((sync_mark_b >> (31 - k)) & 1u);

  /* data and postamble */
  for (k = 0; k < CRZ_DATA_BITS; k++)
    c[CRZ_DATA_OFFSET + k] = (uint8_t)(data[k] & 1u);
  pos = CRZ_DATA_OFFSET + CRZ_DATA_BITS;
  for (k = 0; k < CRZ_POSTAMBLE_BITS; k++)
    c[pos + k] = (uint8_t)(k & 1);
}

void crz_model_precode(const uint8_t *c, int count, uint8_t *x)
{
  uint8_t previous = 0;
  int k;

  for (k = 0; k < count; k++) {
    previous = (uint8_t)((c[k] ^ previous) & 1u);
    x[k] = previous;
  }
}

void crz_model_ideal_samples(const uint8_t *x, int count, const int8_t g[CRZ_TARGET_TAPS], int8_t *y)
{
  int a[CRZ_TARGET_TAPS];
  int level;
  int k;
  int t;

  /* start from a(-1) = a(-2) = -1, as after the precoder's x(-1) = 0 */
  for (t = 0; t < CRZ_TARGET_TAPS; t++)
    a[t] = -1;
  for (k = 0; k < count; k++) {
    for (t = CRZ_TARGET_TAPS - 1; t > 0; t--)
      a[t] = a[t - 1];
    a[0] = x[k] ? 1 : -1;
    level = 0;
    for (t = 0; t < CRZ_TARGET_TAPS; t++)
      level += g[t] * a[t];
    level *= 1 << CRZ_TARGET_SHIFT;
    y[k] = (int8_t)crz_model_clamp(level, -128, 127);
  }
}

int crz_model_clamp(int value, int low, int high)
{
  if (value < low)
    return low;
  if (value > high)
    return high;
  return value;
}

int crz_model_sat_llr(int value)
{
  return crz_model_clamp(value, -CRZ_LLR_MAX, CRZ_LLR_MAX);
}
