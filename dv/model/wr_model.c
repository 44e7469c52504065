/* Write path reference model */

#include <stdlib.h>
#include <string.h>

#include "crz_ldpc_code.h"
#include "crz_model.h"
#include "svdpi.h"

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

/* Modulation code: the 65,536 smallest valid 17-bit words, in increasing order */

static uint32_t mod_code[65536];
static int32_t mod_rank[1 << CRZ_MOD_OUT_W];
static int mod_ready;
static int mod_valid_count;

/* Position i of a codeword is its bit 16 - i, recorded i-th */
static int mod_bit(uint32_t word, int position)
{
  return (int)((word >> (CRZ_MOD_OUT_W - 1 - position)) & 1u);
}

int crz_wr_mod_valid(uint32_t word)
{
  int ones = 0;
  int lead_ones = 0;
  int lead_zeros = 0;
  int trail_ones = 0;
  int trail_zeros = 0;
  int even = 0;
  int odd = 0;
  int i;

  /* no run of more than 4 ones, and a 1 in each interleave */
  for (i = 0; i < CRZ_MOD_OUT_W; i++) {
    int bit = mod_bit(word, i);
    ones = bit ? ones + 1 : 0;
    if (ones > 4)
      return 0;
    if (bit && (i & 1))
      odd = 1;
    if (bit && !(i & 1))
      even = 1;
  }
  if (!even || !odd)
    return 0;

  /* leading and trailing runs */
  while (lead_ones < CRZ_MOD_OUT_W && mod_bit(word, lead_ones))
    lead_ones++;
  while (lead_zeros < CRZ_MOD_OUT_W && !mod_bit(word, lead_zeros))
    lead_zeros++;
  while (trail_ones < CRZ_MOD_OUT_W && mod_bit(word, CRZ_MOD_OUT_W - 1 - trail_ones))
    trail_ones++;
  while (trail_zeros < CRZ_MOD_OUT_W && !mod_bit(word, CRZ_MOD_OUT_W - 1 - trail_zeros))
    trail_zeros++;
  return lead_ones <= 2 && trail_ones <= 2 && lead_zeros <= 7 && trail_zeros <= 7;
}

static void mod_build(void)
{
  uint32_t word;
  int rank = 0;

  if (mod_ready)
    return;
  for (word = 0; word < (1u << CRZ_MOD_OUT_W); word++) {
    mod_rank[word] = -1;
    if (!crz_wr_mod_valid(word))
      continue;
    if (rank < 65536) {
      mod_code[rank] = word;
      mod_rank[word] = rank;
    }
    rank++;
  }
  mod_valid_count = rank;
  mod_ready = 1;
}

int crz_wr_mod_valid_count(void)
{
  mod_build();
  return mod_valid_count;
}

uint32_t crz_wr_mod_encode(uint32_t user_word)
{
  mod_build();
  return mod_code[user_word & 0xFFFFu];
}

uint32_t crz_wr_mod_decode(uint32_t code)
{
  mod_build();
  code &= (1u << CRZ_MOD_OUT_W) - 1u;
  return mod_rank[code] < 0 ? 0u : (uint32_t)mod_rank[code];
}

void crz_wr_modulate(const uint8_t u[CRZ_USER_BITS], uint8_t v[CRZ_CODED_BITS])
{
  int m;
  int i;

  for (m = 0; m < CRZ_MOD_WORDS; m++) {
    uint32_t word = 0;
    uint32_t code;

    /* u[16m] is the most significant bit of the word */
    for (i = 0; i < CRZ_MOD_IN_W; i++)
      word = (word << 1) | (u[CRZ_MOD_IN_W * m + i] & 1u);
    code = crz_wr_mod_encode(word);
    for (i = 0; i < CRZ_MOD_OUT_W; i++)
      v[CRZ_MOD_OUT_W * m + i] = (uint8_t)mod_bit(code, i);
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

/* Whole sector from the AXI words to the write port */
void crz_model_write_sector(const uint32_t words[CRZ_SECTOR_WORDS], const uint8_t table[8],
                            int enable, uint8_t nrz[CRZ_SECTOR_BITS],
                            uint8_t precomp[CRZ_SECTOR_BITS])
{
  uint8_t u[CRZ_USER_BITS];
  uint8_t v[CRZ_CODED_BITS];
  uint8_t p[CRZ_LDPC_PARITY];
  uint8_t data[CRZ_DATA_BITS];
  uint8_t c[CRZ_SECTOR_BITS];

  crz_wr_user_bits(words, u);
  crz_wr_modulate(u, v);
  crz_wr_ldpc_encode(v, p);
  crz_wr_data_field(v, p, data);
  crz_wr_sector_bits(data, c);
  crz_wr_precode(c, table, enable, nrz, precomp);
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

/* Open-array DPI entry points */

/* Write status queue */

void crz_wr_status_reset(crz_wr_status_queue *queue)
{
  queue->held = 0;
  queue->lost = 0;
}

int crz_wr_status_decide(crz_wr_status_queue *queue)
{
  if (queue->held >= CRZ_WR_STATUS_HELD) {
    if (queue->lost != 0xFFFFFFFFu)
      queue->lost++;
    return 0;
  }
  queue->held++;
  return 1;
}

int crz_wr_status_take(crz_wr_status_queue *queue)
{
  if (queue->held == 0)
    return 0;
  queue->held--;
  return 1;
}

int crz_wr_status_soft_reset(const crz_wr_status_queue *queue)
{
  return queue->held > 1 ? queue->held - 1 : 0;
}

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Take open arrays here, so the simulator passes a pointer instead of copying every element
 * in generated code. Sized arrays of 39,098 elements make the DPI glue too large to compile.
 */
void crz_dpi_write_sector(const svOpenArrayHandle words, const svOpenArrayHandle table,
                          int enable, const svOpenArrayHandle nrz,
                          const svOpenArrayHandle precomp);
void crz_dpi_stream_runs(const svOpenArrayHandle nrz, int *k, int *mtr, int *i_run);
int crz_dpi_wr_status(int event);

void crz_dpi_write_sector(const svOpenArrayHandle words, const svOpenArrayHandle table,
                          int enable, const svOpenArrayHandle nrz,
                          const svOpenArrayHandle precomp)
{
  crz_model_write_sector((const uint32_t *)svGetArrayPtr(words),
                         (const uint8_t *)svGetArrayPtr(table), enable,
                         (uint8_t *)svGetArrayPtr(nrz), (uint8_t *)svGetArrayPtr(precomp));
}

void crz_dpi_stream_runs(const svOpenArrayHandle nrz, int *k, int *mtr, int *i_run)
{
  crz_wr_stream_runs((const uint8_t *)svGetArrayPtr(nrz), k, mtr, i_run);
}

int crz_dpi_wr_status(int event)
{
  static crz_wr_status_queue queue;

  switch (event) {
  case 0:
    crz_wr_status_reset(&queue);
    return 0;
  case 1:
    return crz_wr_status_decide(&queue);
  case 2:
    return crz_wr_status_take(&queue);
  case 4:
    return crz_wr_status_soft_reset(&queue);
  default:
    return (int)queue.lost;
  }
}

#ifdef __cplusplus
}
#endif
