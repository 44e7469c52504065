/* Format unit model: preamble, sync search, framing and erasure ranges */

#include <string.h>

#include "crz_model_read.h"

static const uint32_t sync_mark_a = 0x31EE6C16u;
static const uint32_t sync_mark_b = 0xC27B0352u;

/* Detection limit, search span and forced framing offset, in sector bits */
#define DETECT_LIMIT 352
#define SEARCH_END 415
#define WINDOW_B_FIRST 360
#define FORCED_FRAME 360
#define MARK_A_END 191
#define MARK_B_END 383
#define RANGE_FLOOR 95

/*
 * Compare transition bits s(b) = c(b) xor c(b-1). s(b) is left out when bit b or bit b-1 is
 * erased, and s(0) and s(1) always, because c(0) takes in the level before the gate.
 */
static int mark_match(const uint8_t *c, const uint8_t *erase, int count, int q, uint32_t mark,
                      const crz_fmt_param *param)
{
  int distance = 0;
  int used = 0;
  int i;

  if (q < 31 || q >= count)
    return 0;
  for (i = 0; i < 32; i++) {
    int b = q - 31 + i;
    if (b < 2 || erase[b] || erase[b - 1])
      continue;
    used++;
    if ((c[b] ^ c[b - 1]) != ((mark >> (31 - i)) & 1u))
      distance++;
  }
  return distance <= param->sync_max_distance && used >= param->sync_min_bits;
}

/* Transition pattern of a mark written after a code bit of 1, as in the preamble and gap field */
static uint32_t transitions(uint32_t mark)
{
  return (mark ^ (mark >> 1)) ^ 0x80000000u;
}

static int search(const uint8_t *c, const uint8_t *erase, int count, int first, int last, uint32_t mark,
                  const crz_fmt_param *param)
{
  int q;

  for (q = first; q <= last; q++)
    if (mark_match(c, erase, count, q, mark, param))
      return q;
  return -1;
}

static int max_int(int a, int b)
{
  return a > b ? a : b;
}

static int min_int(int a, int b)
{
  return a < b ? a : b;
}

/*
 * First end position where mark A matches inside first_a..last_a or mark B inside
 * first_b..last_b, A taking a tie
 */
static int search_either(const uint8_t *c, const uint8_t *erase, int count, int first_a, int last_a,
                         int first_b, int last_b, const crz_fmt_param *param, int *is_b)
{
  int q;

  for (q = min_int(first_a, first_b); q <= max_int(last_a, last_b); q++) {
    if (q >= first_a && q <= last_a && mark_match(c, erase, count, q, transitions(sync_mark_a), param)) {
      *is_b = 0;
      return q;
    }
    if (q >= first_b && q <= last_b && mark_match(c, erase, count, q, transitions(sync_mark_b), param)) {
      *is_b = 1;
      return q;
    }
  }
  return -1;
}

void crz_model_format_sector(const uint8_t *x, const uint8_t *erase, const uint8_t *restart, int count,
                             const crz_fmt_param *param, int retry, crz_fmt_result *result)
{
  static uint8_t c[CRZ_FORMAT_MAX_BITS];
  int threshold = param->preamble_threshold > 1 ? param->preamble_threshold : 1;
  int run = 0;
  int is_b = 0;
  int q;
  int first;
  int last;
  int early;
  int close;
  int b;
  int d;
  int in_run = 0;
  int flagged = 0;

  memset(result, 0, sizeof(*result));
  result->preamble = -1;
  result->sync_a = -1;
  result->sync_b = -1;
  result->frame_start = -1;
  if (count > CRZ_FORMAT_MAX_BITS)
    count = CRZ_FORMAT_MAX_BITS;

  /* code bits of the gate, c[0] with x(-1) = 0 and used nowhere */
  for (b = 0; b < count; b++)
    c[b] = (uint8_t)((x[b] ^ (b > 0 ? x[b - 1] : 0)) & 1u);

  /* a restart clock reads x[0] as the level before lane 0 */
  if (restart)
    for (b = 0; b < count; b++)
      if (restart[b])
        c[b] = 0;

  /* preamble run from bit 2, so that no bit leans on c[0] */
  for (b = 2; b < count && b < DETECT_LIMIT; b++) {
    if (c[b] != c[b - 1] && !erase[b] && !erase[b - 1])
      run++;
    else
      run = 0;
    if (run >= threshold) {
      result->preamble = b;
      break;
    }
  }

  /* a detection behind erased bits tells nothing about where the preamble started */
  for (b = 0; b < result->preamble; b++)
    if (erase[b])
      flagged = 1;

  /*
   * window A with either mark after a detection, otherwise window B with mark B. Each mark is
   * taken only from its written end - early to + 32 + late, also behind a late detection.
   */
  early = param->sync_early;
  last = SEARCH_END + param->sync_late;
  result->window_b_last = last;
  if (result->preamble >= 0) {
    q = search_either(c, erase, count, max_int(MARK_A_END - early, RANGE_FLOOR),
                      last - (MARK_B_END - MARK_A_END), max_int(MARK_B_END - early, RANGE_FLOOR), last,
                      param, &is_b);
    if (q >= 0 && is_b)
      result->sync_b = q;
    else
      result->sync_a = q;
  } else {
    first = max_int(MARK_B_END - early, WINDOW_B_FIRST);
    result->sync_b = search(c, erase, count, first, last, transitions(sync_mark_b), param);
  }

  /* framing position, a forced one on the preamble bit of code 0 at or just before the anchor */
  if (result->sync_a >= 0)
    result->frame_start = result->sync_a + 169;
  else if (result->sync_b >= 0)
    result->frame_start = result->sync_b - 23;
  else if (retry == CRZ_RETRY_FORCE_SYNC && result->preamble >= 0 && !flagged)
    result->frame_start = result->preamble - threshold - c[result->preamble - threshold] + FORCED_FRAME;
  else if (retry == CRZ_RETRY_FORCE_SYNC)
    result->frame_start = FORCED_FRAME;

  /* outcome at the closing bit */
  if (result->frame_start < 0) {
    close = result->sync_a >= 0 ? result->sync_a : last;
    result->result = count > close ? CRZ_RESULT_SYNC_MISSED : CRZ_RESULT_GATE_ERROR;
    return;
  }
  close = result->frame_start + CRZ_FRAME_BITS - 1;
  result->frame_bits = count - result->frame_start;
  if (result->frame_bits > CRZ_FRAME_BITS)
    result->frame_bits = CRZ_FRAME_BITS;
  if (result->frame_bits < 0)
    result->frame_bits = 0;
  if (count <= close) {
    result->result = CRZ_RESULT_GATE_ERROR;
    result->captured_partial = result->frame_bits > 0;
    return;
  }
  result->result = CRZ_RESULT_GOOD;
  result->has_data = 1;

  /* erasure ranges over the data bits */
  for (d = 0; d < CRZ_DATA_BITS; d++) {
    int erased = erase[result->frame_start + CRZ_FRAME_LEAD + d];
    if (erased) {
      result->erased_bits++;
      if (!in_run) {
        if (result->range_count < CRZ_ERASE_RANGES) {
          result->range_first[result->range_count] = d;
          result->range_count++;
        }
      }
      result->range_last[result->range_count - 1] = d;
    }
    in_run = erased;
  }
  if (result->erased_bits > 16383)
    result->erased_bits = 16383;
}
