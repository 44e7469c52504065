/* Modulation code test vectors */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "crz_model.h"

static int usage(void)
{
  fprintf(stderr, "usage: mod_vectors encoder|decoder\n");
  return 2;
}

int main(int argc, char **argv)
{
  uint32_t value;

  if (argc != 2)
    return usage();

  /* every 16-bit user word and its codeword */
  if (strcmp(argv[1], "encoder") == 0) {
    for (value = 0; value < (1u << CRZ_MOD_IN_W); value++)
      printf("%04x %05x\n", value, crz_wr_mod_encode(value));
    fprintf(stderr, "mod_vectors: %u encoder vectors\n", value);
    return 0;
  }

  /* every 17-bit word and its rank, zero outside the codeword set */
  if (strcmp(argv[1], "decoder") == 0) {
    for (value = 0; value < (1u << CRZ_MOD_OUT_W); value++)
      printf("%05x %04x\n", value, crz_wr_mod_decode(value));
    fprintf(stderr, "mod_vectors: %u decoder vectors\n", value);
    return 0;
  }

  return usage();
}
