/* Read output model */

#include <string.h>

#include "crz_model_read.h"

uint32_t crz_model_read_crc32(const uint8_t *bytes, int count)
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

void crz_model_user_to_words(const uint8_t u[CRZ_USER_BITS], uint32_t words[CRZ_SECTOR_WORDS],
                             uint32_t *stored_crc)
{
  uint32_t crc = 0;
  int byte;
  int bit;
  uint32_t value;

  /* pack bytes LSB first into little-endian words */
  memset(words, 0, sizeof(uint32_t) * CRZ_SECTOR_WORDS);
  for (byte = 0; byte < CRZ_USER_BITS / 8; byte++) {
    value = 0;
    for (bit = 0; bit < 8; bit++)
      value |= (uint32_t)(u[8 * byte + bit] & 1u) << bit;
    if (byte < 4 * CRZ_SECTOR_WORDS)
      words[byte / 4] |= value << (8 * (byte % 4));
    else
      crc |= value << (8 * (byte - 4 * CRZ_SECTOR_WORDS));
  }
  *stored_crc = crc;
}

int crz_model_read_crc_ok(const uint32_t words[CRZ_SECTOR_WORDS], uint32_t stored_crc)
{
  uint8_t bytes[4 * CRZ_SECTOR_WORDS];
  int byte;

  for (byte = 0; byte < 4 * CRZ_SECTOR_WORDS; byte++)
    bytes[byte] = (uint8_t)(words[byte / 4] >> (8 * (byte % 4)));
  return crz_model_read_crc32(bytes, 4 * CRZ_SECTOR_WORDS) == stored_crc;
}
