/* Write path reference model */

#include <stdlib.h>
#include <string.h>

#include "crz_ldpc_code.h"
#include "crz_model.h"

static const uint32_t wr_sync_mark_a = 0x31EE6C16u;
static const uint32_t wr_sync_mark_b = 0xC27B0352u;

/* CRC-32, bit by bit */

uint32_t crz_wr_crc32(const uint8_t *bytes, int count)
{
  uint32_t crc = 0xFFFFFFFFu;
  int i;
  int bit;

  for (i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (bit = 0; bit < 8; bit++)
      crc = (crc >> 1) ^ ((crc & 1u) ? 0xEDB88320u : 0u);
  }
  return crc ^ 0xFFFFFFFFu;
}

uint32_t crz_wr_sector_crc(const uint32_t words[CRZ_SECTOR_WORDS])
{
  uint8_t bytes[CRZ_SECTOR_WORDS * 4];
  int b;

  for (b = 0; b < CRZ_SECTOR_WORDS * 4; b++)
    bytes[b] = (uint8_t)(words[b / 4] >> (8 * (b % 4)));
  return crz_wr_crc32(bytes, CRZ_SECTOR_WORDS * 4);
}

/* User bit stream: each byte LSB first, then the CRC as word 1024 */
void crz_wr_user_bits(const uint32_t words[CRZ_SECTOR_WORDS], uint8_t u[CRZ_USER_BITS])
{
  uint32_t crc = crz_wr_sector_crc(words);
  int w;
  int i;

  for (w = 0; w <= CRZ_SECTOR_WORDS; w++) {
    uint32_t word = w < CRZ_SECTOR_WORDS ? words[w] : crc;
    for (i = 0; i < 32; i++)
      u[32 * w + i] = (uint8_t)((word >> i) & 1u);
  }
}

/* LDPC encoder */

static void rotate_xor(uint8_t *acc, const uint8_t *block, int shift)
{
  int i;

  for (i = 0; i < CRZ_LDPC_Z; i++)
    acc[i] ^= block[(i + shift) % CRZ_LDPC_Z];
}

void crz_wr_ldpc_encode(const uint8_t v[CRZ_CODED_BITS], uint8_t p[CRZ_LDPC_PARITY])
{
  uint8_t info[CRZ_LDPC_K];
  uint8_t syndrome[CRZ_LDPC_ROWS][CRZ_LDPC_Z];
  uint8_t *block[CRZ_LDPC_ROWS];
  int x = crz_ldpc_shift[0][CRZ_LDPC_INFO_COLS];
  int r;
  int c;
  int j;

  /* place the shortened zeros ahead of v */
  memset(info, 0, CRZ_LDPC_SHORTEN);
  memcpy(info + CRZ_LDPC_SHORTEN, v, CRZ_CODED_BITS);

  /* information syndrome of every base row */
  memset(syndrome, 0, sizeof(syndrome));
  for (r = 0; r < CRZ_LDPC_ROWS; r++)
    for (c = 0; c < CRZ_LDPC_INFO_COLS; c++)
      if (crz_ldpc_shift[r][c] >= 0)
        rotate_xor(syndrome[r], info + c * CRZ_LDPC_Z, crz_ldpc_shift[r][c]);

  for (j = 0; j < CRZ_LDPC_ROWS; j++)
    block[j] = p + j * CRZ_LDPC_Z;

  /* P0 is the sum of all syndromes */
  memset(block[0], 0, CRZ_LDPC_Z);
  for (r = 0; r < CRZ_LDPC_ROWS; r++)
    for (j = 0; j < CRZ_LDPC_Z; j++)
      block[0][j] ^= syndrome[r][j];

  /* walk the staircase */
  memcpy(block[1], syndrome[0], CRZ_LDPC_Z);
  rotate_xor(block[1], block[0], x);
  for (j = 1; j <= 13; j++) {
    int i;
    for (i = 0; i < CRZ_LDPC_Z; i++)
      block[j + 1][i] = syndrome[j][i] ^ block[j][i] ^ (j == 7 ? block[0][i] : 0);
  }
}

/* Checks not satisfied by a codeword, evaluated on the expanded H */
int crz_wr_ldpc_syndrome_weight(const uint8_t codeword[CRZ_LDPC_N])
{
  int weight = 0;
  int r;
  int c;
  int i;

  for (r = 0; r < CRZ_LDPC_ROWS; r++)
    for (i = 0; i < CRZ_LDPC_Z; i++) {
      int parity = 0;
      for (c = 0; c < CRZ_LDPC_COLS; c++) {
        int s = crz_ldpc_shift[r][c];
        if (s >= 0)
          parity ^= codeword[c * CRZ_LDPC_Z + (i + s) % CRZ_LDPC_Z] & 1;
      }
      weight += parity;
    }
  return weight;
}

/* Sector layout */

void crz_wr_data_field(const uint8_t v[CRZ_CODED_BITS], const uint8_t p[CRZ_LDPC_PARITY],
                       uint8_t data[CRZ_DATA_BITS])
{
  int pos = 0;
  int m;
  int group = 0;

  /* codewords with a parity group after the first 15 of every block of 16 */
  for (m = 0; m < CRZ_MOD_WORDS; m++) {
    memcpy(data + pos, v + m * CRZ_MOD_OUT_W, CRZ_MOD_OUT_W);
    pos += CRZ_MOD_OUT_W;
    if (m < CRZ_BLOCKS * CRZ_BLOCK_CODEWORDS && m % CRZ_BLOCK_CODEWORDS != CRZ_BLOCK_CODEWORDS - 1) {
      data[pos++] = p[2 * group];
      data[pos++] = p[2 * group + 1];
      group++;
    }
  }
}

static int put_pattern(uint8_t *c, int pos, int count)
{
  int k;

  for (k = 0; k < count; k++)
    c[pos + k] = (uint8_t)(k & 1);
  return pos + count;
}

static int put_mark(uint8_t *c, int pos, uint32_t mark)
{
  int k;

  for (k = 0; k < CRZ_SYNC_BITS; k++)
    c[pos + k] = (uint8_t)((mark >> (CRZ_SYNC_BITS - 1 - k)) & 1u);
  return pos + CRZ_SYNC_BITS;
}

void crz_wr_sector_bits(const uint8_t data[CRZ_DATA_BITS], uint8_t c[CRZ_SECTOR_BITS])
{
  int pos = 0;

  pos = put_pattern(c, pos, CRZ_PREAMBLE_BITS);
  pos = put_mark(c, pos, wr_sync_mark_a);
  pos = put_pattern(c, pos, CRZ_GAP_BITS);
  pos = put_mark(c, pos, wr_sync_mark_b);
  memcpy(c + pos, data, CRZ_DATA_BITS);
  pos += CRZ_DATA_BITS;
  put_pattern(c, pos, CRZ_POSTAMBLE_BITS);
}

/* Precoder and precompensation */

void crz_wr_precode(const uint8_t c[CRZ_SECTOR_BITS], const uint8_t table[8], int enable,
                    uint8_t nrz[CRZ_SECTOR_BITS], uint8_t precomp[CRZ_SECTOR_BITS])
{
  uint8_t x = 0;
  int k;

  for (k = 0; k < CRZ_SECTOR_BITS; k++) {
    int c1 = k >= 1 ? c[k - 1] : 0;
    int c2 = k >= 2 ? c[k - 2] : 0;
    int c3 = k >= 3 ? c[k - 3] : 0;

    x = (uint8_t)(x ^ (c[k] & 1u));
    nrz[k] = x;
    precomp[k] = (uint8_t)((enable && c[k]) ? table[c1 | (c2 << 1) | (c3 << 2)] & 7u : 0u);
  }
}

/* Longest runs in the written data field: zeros, ones, and zeros of each interleave */
void crz_wr_stream_runs(const uint8_t nrz[CRZ_SECTOR_BITS], int *k, int *mtr, int *i_run)
{
  int zeros = 0;
  int ones = 0;
  int interleave[2] = {0, 0};
  int d;

  *k = 0;
  *mtr = 0;
  *i_run = 0;
  for (d = 0; d < CRZ_DATA_BITS; d++) {
    int pos = CRZ_DATA_OFFSET + d;
    int c = (nrz[pos] ^ nrz[pos - 1]) & 1;

    zeros = c ? 0 : zeros + 1;
    ones = c ? ones + 1 : 0;
    interleave[d & 1] = c ? 0 : interleave[d & 1] + 1;
    if (zeros > *k)
      *k = zeros;
    if (ones > *mtr)
      *mtr = ones;
    if (interleave[d & 1] > *i_run)
      *i_run = interleave[d & 1];
  }
}
