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
