/* Write model checks */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

static int check_crc(void)
{
  static const char text[] = "123456789";
  uint32_t words[CRZ_SECTOR_WORDS];
  uint32_t crc = crz_wr_crc32((const uint8_t *)text, 9);
  int failures = 0;

  /* standard check value, and a zero sector */
  printf("wr_model: CRC-32 of \"123456789\" is %08X\n", (unsigned)crc);
  if (crc != 0xCBF43926u)
    failures++;
  memset(words, 0, sizeof(words));
  crc = crz_wr_sector_crc(words);
  printf("wr_model: CRC-32 of 4,096 zero bytes is %08X\n", (unsigned)crc);
  if (crc != 0xC71C0011u)
    failures++;
  return failures;
}

static int check_modulation(crz_rng *rng)
{
  static const uint32_t examples[5][2] = {{0x0000, 0x00201}, {0x0001, 0x00203},
                                          {0x1234, 0x01A2C}, {0x8000, 0x0B170},
                                          {0xFFFF, 0x16583}};
  static uint8_t u[CRZ_USER_BITS];
  static uint8_t v[CRZ_CODED_BITS];
  int failures = 0;
  int bad = 0;
  int zeros = 0;
  int ones = 0;
  int interleave[2] = {0, 0};
  int k = 0;
  int mtr = 0;
  int i_run = 0;
  uint32_t w;
  int i;
  int trial;

  /* codeword count and the documented examples */
  printf("wr_model: %d valid 17-bit words\n", crz_wr_mod_valid_count());
  if (crz_wr_mod_valid_count() != 82158)
    failures++;
  for (i = 0; i < 5; i++)
    if (crz_wr_mod_encode(examples[i][0]) != examples[i][1]) {
      printf("wr_model: word %04X encodes to %05X, expected %05X\n", (unsigned)examples[i][0],
             (unsigned)crz_wr_mod_encode(examples[i][0]), (unsigned)examples[i][1]);
      failures++;
    }

  /* every word round trip, and every non-codeword decodes to 0 */
  for (w = 0; w < 65536; w++)
    if (crz_wr_mod_decode(crz_wr_mod_encode(w)) != w || !crz_wr_mod_valid(crz_wr_mod_encode(w)))
      bad++;
  for (w = 0; w < (1u << CRZ_MOD_OUT_W); w++)
    if ((!crz_wr_mod_valid(w) || w > 0x16583u) && crz_wr_mod_decode(w) != 0)
      bad++;
  printf("wr_model: modulation round trip: %d mismatches\n", bad);
  failures += bad != 0;

  /* run limits of a random coded stream */
  for (trial = 0; trial < 8; trial++) {
    for (i = 0; i < CRZ_USER_BITS; i++)
      u[i] = (uint8_t)(crz_rng_next(rng) >> 63);
    crz_wr_modulate(u, v);
    for (i = 0; i < CRZ_CODED_BITS; i++) {
      zeros = v[i] ? 0 : zeros + 1;
      ones = v[i] ? ones + 1 : 0;
      interleave[i & 1] = v[i] ? 0 : interleave[i & 1] + 1;
      k = zeros > k ? zeros : k;
      mtr = ones > mtr ? ones : mtr;
      i_run = interleave[i & 1] > i_run ? interleave[i & 1] : i_run;
    }
  }
  printf("wr_model: random coded stream runs: k %d, MTR %d, I %d\n", k, mtr, i_run);
  if (k > 14 || mtr > 4 || i_run > 15)
    failures++;
  return failures;
}

static int check_ldpc(crz_rng *rng)
{
  static uint8_t v[CRZ_CODED_BITS];
  static uint8_t p[CRZ_LDPC_PARITY];
  static uint8_t codeword[CRZ_LDPC_N];
  int failures = 0;
  int trial;
  int i;

  for (trial = 0; trial < 4; trial++) {
    int weight;
    int flipped;

    for (i = 0; i < CRZ_CODED_BITS; i++)
      v[i] = (uint8_t)(trial == 0 ? 0 : crz_rng_next(rng) >> 63);
    crz_wr_ldpc_encode(v, p);
    memset(codeword, 0, sizeof(codeword));
    memcpy(codeword + CRZ_LDPC_SHORTEN, v, CRZ_CODED_BITS);
    memcpy(codeword + CRZ_LDPC_K, p, CRZ_LDPC_PARITY);
    weight = crz_wr_ldpc_syndrome_weight(codeword);

    /* one flipped bit must break three checks */
    i = CRZ_LDPC_SHORTEN + (int)(crz_rng_next(rng) % (CRZ_LDPC_N - CRZ_LDPC_SHORTEN));
    codeword[i] ^= 1u;
    flipped = crz_wr_ldpc_syndrome_weight(codeword);
    printf("wr_model: LDPC word %d: syndrome weight %d, %d after flipping bit %d\n", trial, weight,
           flipped, i);
    if (weight != 0 || flipped < 2)
      failures++;
  }
  return failures;
}

static int check_layout(crz_rng *rng)
{
  static uint8_t v[CRZ_CODED_BITS];
  static uint8_t p[CRZ_LDPC_PARITY];
  static uint8_t codeword[CRZ_LDPC_N];
  static uint8_t data[CRZ_DATA_BITS];
  static uint8_t other[CRZ_DATA_BITS];
  static uint8_t c[CRZ_SECTOR_BITS];
  static uint8_t c_other[CRZ_SECTOR_BITS];
  int failures = 0;
  int i;

  /* compare with the read model's independent position map */
  for (i = 0; i < CRZ_CODED_BITS; i++)
    v[i] = (uint8_t)(crz_rng_next(rng) >> 63);
  for (i = 0; i < CRZ_LDPC_PARITY; i++)
    p[i] = (uint8_t)(crz_rng_next(rng) >> 63);
  crz_wr_data_field(v, p, data);
  memset(codeword, 0, sizeof(codeword));
  memcpy(codeword + CRZ_LDPC_SHORTEN, v, CRZ_CODED_BITS);
  memcpy(codeword + CRZ_LDPC_K, p, CRZ_LDPC_PARITY);
  crz_model_codeword_to_data(codeword, other);
  if (memcmp(data, other, CRZ_DATA_BITS) != 0)
    failures++;
  crz_wr_sector_bits(data, c);
  crz_model_sector_code_bits(data, c_other);
  if (memcmp(c, c_other, CRZ_SECTOR_BITS) != 0)
    failures++;
  printf("wr_model: data field and sector layout against the read model map: %s\n",
         failures ? "differ" : "agree");
  return failures;
}

static int check_precode(void)
{
  static const uint8_t c[8] = {1, 1, 0, 1, 0, 0, 1, 1};
  static const uint8_t want_x[8] = {1, 0, 0, 1, 1, 1, 0, 1};
  static const uint8_t table[8] = {1, 2, 3, 4, 5, 6, 7, 0};
  static const uint8_t want_pc[8] = {1, 2, 0, 7, 0, 0, 5, 2};
  uint8_t sector[CRZ_SECTOR_BITS];
  uint8_t nrz[CRZ_SECTOR_BITS];
  uint8_t precomp[CRZ_SECTOR_BITS];
  int failures = 0;
  int k;

  /* small hand-worked pattern at the start of a sector */
  memset(sector, 0, sizeof(sector));
  memcpy(sector, c, sizeof(c));
  crz_wr_precode(sector, table, 1, nrz, precomp);
  for (k = 0; k < 8; k++)
    if (nrz[k] != want_x[k] || precomp[k] != want_pc[k])
      failures++;
  crz_wr_precode(sector, table, 0, nrz, precomp);
  for (k = 0; k < 8; k++)
    if (precomp[k] != 0)
      failures++;
  printf("wr_model: precoder and precompensation pattern: %s\n", failures ? "wrong" : "ok");
  return failures ? 1 : 0;
}

static int check_status_queue(void)
{
  crz_wr_status_queue queue;
  int kept = 0;
  int failures = 0;
  int i;

  /* port held off: the first 5 are kept, every later one dropped */
  crz_wr_status_reset(&queue);
  for (i = 0; i < 8; i++)
    kept += crz_wr_status_decide(&queue);
  if (kept != 5 || queue.lost != 3)
    failures++;

  /* one take makes room for exactly one more */
  if (!crz_wr_status_take(&queue) || !crz_wr_status_decide(&queue) || crz_wr_status_decide(&queue))
    failures++;
  if (queue.lost != 4)
    failures++;

  /* a soft reset turns the four queued statuses ABORTED, not the one at the port */
  if (crz_wr_status_soft_reset(&queue) != CRZ_WR_STATUS_QUEUE)
    failures++;

  /* drained, nothing more to take, and a hard reset counts nothing */
  for (i = 0; i < CRZ_WR_STATUS_HELD; i++)
    if (!crz_wr_status_take(&queue))
      failures++;
  if (crz_wr_status_take(&queue))
    failures++;
  crz_wr_status_decide(&queue);
  crz_wr_status_reset(&queue);
  if (queue.held != 0 || queue.lost != 0)
    failures++;
  printf("wr_model: write status queue keeps %d of 8 with the port held off: %s\n", kept,
         failures ? "wrong" : "ok");
  return failures ? 1 : 0;
}

int crz_wr_check(int seed)
{
  crz_rng rng;
  int failures = 0;

  crz_rng_seed(&rng, (uint64_t)(uint32_t)seed);
  failures += check_crc();
  failures += check_precode();
  failures += check_modulation(&rng);
  failures += check_ldpc(&rng);
  failures += check_layout(&rng);
  failures += check_status_queue();
  printf("wr_model: %d failures\n", failures);
  return failures;
}
