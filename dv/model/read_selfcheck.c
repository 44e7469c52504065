/* Read model self-checks */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model_read.h"

static int check_position_map(void)
{
  int32_t *owner;
  int failures = 0;
  int parity = 0;
  int info = 0;
  int d;
  int j;

  /* map every data bit to a distinct codeword bit */
  owner = (int32_t *)malloc(sizeof(int32_t) * CRZ_LDPC_N);
  crz_model_codeword_map(owner);
  for (j = 0; j < CRZ_LDPC_N; j++) {
    if (j < CRZ_LDPC_SHORTEN) {
      if (owner[j] != -1)
        failures++;
    } else if (owner[j] < 0) {
      failures++;
    } else if (j < CRZ_LDPC_K) {
      info++;
    } else {
      parity++;
    }
  }
  if (info != CRZ_CODED_BITS || parity != CRZ_LDPC_PARITY)
    failures++;

  /* spot-check block edges against the written layout */
  if (crz_model_data_to_codeword(0) != CRZ_LDPC_SHORTEN)
    failures++;
  if (crz_model_data_to_codeword(17) != CRZ_LDPC_K || crz_model_data_to_codeword(18) != CRZ_LDPC_K + 1)
    failures++;
  if (crz_model_data_to_codeword(19) != CRZ_LDPC_SHORTEN + 17)
    failures++;
  if (crz_model_data_to_codeword(301) != CRZ_LDPC_SHORTEN + 16 * 17 - 1)
    failures++;
  if (crz_model_data_to_codeword(302) != CRZ_LDPC_SHORTEN + 16 * 17)
    failures++;
  if (crz_model_data_to_codeword(CRZ_DATA_BITS - 1) != CRZ_LDPC_K - 1)
    failures++;

  /* walk the last parity group of the last block */
  d = 127 * CRZ_BLOCK_BITS + 14 * 19 + 17;
  if (crz_model_data_to_codeword(d) != CRZ_LDPC_N - 2 || crz_model_data_to_codeword(d + 1) != CRZ_LDPC_N - 1)
    failures++;

  free(owner);
  printf("read model: position map %s\n", failures ? "FAILED" : "ok");
  return failures;
}

static int check_crc(void)
{
  static const uint8_t check_string[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  uint8_t *u;
  uint32_t words[CRZ_SECTOR_WORDS];
  uint32_t stored;
  int failures = 0;
  int k;

  /* check the standard test vector */
  if (crz_model_read_crc32(check_string, 9) != 0xCBF43926u)
    failures++;

  /* pack a known user stream and check byte order */
  u = (uint8_t *)calloc(CRZ_USER_BITS, 1);
  u[0] = 1;
  u[8 + 7] = 1;
  u[32 * 1023 + 31] = 1;
  for (k = 0; k < 32; k++)
    u[32768 + k] = (uint8_t)((0x80000001u >> k) & 1u);
  crz_model_user_to_words(u, words, &stored);
  if (words[0] != 0x00008001u || words[1023] != 0x80000000u || stored != 0x80000001u)
    failures++;
  free(u);

  printf("read model: CRC and word packing %s\n", failures ? "FAILED" : "ok");
  return failures;
}

int crz_model_read_selfcheck(int seed)
{
  int failures = 0;

  printf("read model: self-check, seed %d\n", seed);
  failures += check_position_map();
  failures += check_crc();
  printf("read model: %d failures\n", failures);
  return failures;
}
