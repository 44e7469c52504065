/* Read model self-checks */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

static uint32_t next_random(uint32_t *state)
{
  *state ^= *state << 13;
  *state ^= *state >> 17;
  *state ^= *state << 5;
  return *state;
}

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

/* Check the map of the reduced code at a lifting size of 8 against its written layout */
static int check_reduced_map(void)
{
  int32_t *owner;
  int failures = 0;
  int parity = 0;
  int info = 0;
  int last;
  int j;

  if (crz_model_ldpc_set_z(8) != 0) {
    printf("read model: reduced position map FAILED (lifting size 8 refused)\n");
    return 1;
  }

  /* 6 known zeros, 1,096 info bits, 120 parity bits and 4 blocks of 302 data bits */
  owner = (int32_t *)malloc(sizeof(int32_t) * CRZ_LDPC_N);
  crz_model_codeword_map(owner);
  for (j = 0; j < 152 * 8; j++) {
    if (j < 6) {
      if (owner[j] != -1)
        failures++;
    } else if (owner[j] < 0) {
      failures++;
    } else if (j < 137 * 8) {
      info++;
    } else {
      parity++;
    }
  }
  if (crz_model_data_bits() != 1210 || info != 1090 || parity != 120)
    failures++;
  if (crz_model_data_to_codeword(0) != 6 || crz_model_data_to_codeword(17) != 1096 ||
      crz_model_data_to_codeword(19) != 23)
    failures++;

  /* last parity group of block 3, then the two tail bits of the modulation code */
  last = 3 * CRZ_BLOCK_BITS + 14 * 19 + 17;
  if (crz_model_data_to_codeword(last) != 1214 || crz_model_data_to_codeword(last + 1) != 1215)
    failures++;
  if (crz_model_data_to_codeword(1208) != 1094 || crz_model_data_to_codeword(1209) != 1095 ||
      crz_model_data_to_codeword(1210) != -1)
    failures++;

  free(owner);
  crz_model_ldpc_set_z(CRZ_LDPC_Z);
  printf("read model: reduced position map %s\n", failures ? "FAILED" : "ok");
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

static void ideal_frame(uint32_t *random, const int8_t g[CRZ_TARGET_TAPS], uint8_t *c, int8_t *frame)
{
  uint8_t *data;
  uint8_t *x;
  int8_t *y;
  int k;

  data = (uint8_t *)malloc(CRZ_DATA_BITS);
  x = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  y = (int8_t *)malloc(CRZ_SECTOR_BITS);
  for (k = 0; k < CRZ_DATA_BITS; k++)
    data[k] = (uint8_t)(next_random(random) & 1u);
  crz_model_sector_code_bits(data, c);
  crz_model_precode(c, CRZ_SECTOR_BITS, x);
  crz_model_ideal_samples(x, CRZ_SECTOR_BITS, g, y);
  memcpy(frame, y + CRZ_FRAME_OFFSET, CRZ_FRAME_BITS);
  free(data);
  free(x);
  free(y);
}

static int check_sova_ideal(int seed)
{
  static const int8_t targets[3][CRZ_TARGET_TAPS] = {{2, 3, 1}, {3, 1, -2}, {1, 2, 1}};
  uint32_t random = 0x9E3779B9u ^ (uint32_t)seed;
  crz_sd_param param;
  uint8_t *c;
  uint8_t *x;
  uint8_t *erase;
  int8_t *frame;
  int8_t *llr;
  int failures = 0;
  int target;
  int p;
  int k;

  c = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  x = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  erase = (uint8_t *)calloc(CRZ_FRAME_BITS, 1);
  frame = (int8_t *)malloc(CRZ_FRAME_BITS);
  llr = (int8_t *)malloc(CRZ_DATA_BITS);

  /* compare the known mark B tail with the sector's code bits */
  crz_model_sector_code_bits(erase, c);
  for (k = 0; k < CRZ_FRAME_LEAD; k++)
    if (c[CRZ_FRAME_OFFSET + k] != ((0x7B0352u >> (23 - k)) & 1u))
      failures++;
  printf("read model: mark B tail code bits %s\n", failures ? "FAILED" : "ok");

  for (target = 0; target < 3; target++) {
    int wrong = 0;
    int erased_wrong = 0;

    /* noiseless sector on a plain predictor */
    memset(&param, 0, sizeof(param));
    memcpy(param.g, targets[target], sizeof(param.g));
    for (p = 0; p < CRZ_SD_PATTERNS; p++) {
      param.np[p].taps[0] = (int8_t)((int)(next_random(&random) % 61) - 30);
      param.np[p].taps[1] = (int8_t)((int)(next_random(&random) % 31) - 15);
      param.np[p].weight = (uint8_t)(64 + next_random(&random) % 128);
      param.np[p].bias = 10;
    }
    param.llr_shift = (uint8_t)(2 + target);
    ideal_frame(&random, param.g, c, frame);

    /* erase a 128-bit span in the data */
    memset(erase, 0, CRZ_FRAME_BITS);
    for (k = 0; k < 128; k++)
      erase[CRZ_FRAME_LEAD + 5000 + k] = 1;

    crz_model_sova_sector(frame, erase, 0, &param, llr);
    for (k = 0; k < CRZ_DATA_BITS; k++) {
      int code = c[CRZ_DATA_OFFSET + k];
      if (erase[CRZ_FRAME_LEAD + k]) {
        if (llr[k] != 0)
          erased_wrong++;
      } else if ((code == 0 && llr[k] <= 0) || (code == 1 && llr[k] >= 0)) {
        wrong++;
      }
    }
    printf("read model: SOVA ideal target [%d %d %d]: %d sign errors, %d nonzero erased LLRs\n",
           param.g[0], param.g[1], param.g[2], wrong, erased_wrong);
    failures += wrong + erased_wrong;

    /* read the same frame with the other signal polarity */
    for (k = 0; k < CRZ_FRAME_BITS; k++)
      frame[k] = (int8_t)-frame[k];
    crz_model_sova_sector(frame, erase, 0, &param, llr);
    wrong = 0;
    for (k = 0; k < CRZ_DATA_BITS; k++) {
      int code = c[CRZ_DATA_OFFSET + k];
      if (!erase[CRZ_FRAME_LEAD + k] && ((code == 0 && llr[k] <= 0) || (code == 1 && llr[k] >= 0)))
        wrong++;
    }
    printf("read model: SOVA ideal target [%d %d %d], other polarity: %d sign errors\n",
           param.g[0], param.g[1], param.g[2], wrong);
    failures += wrong;
  }

  free(c);
  free(x);
  free(erase);
  free(frame);
  free(llr);
  return failures;
}

static int check_live_ideal(int seed, int lanes, int dc)
{
  static const int8_t target[CRZ_TARGET_TAPS] = {2, 3, 1};
  uint32_t random = 0x85EBCA6Bu ^ (uint32_t)seed;
  crz_live_cfg cfg;
  crz_live_input in;
  crz_live_output out;
  crz_live *live;
  uint8_t *data;
  uint8_t *c;
  uint8_t *x;
  int8_t *y;
  int failures = 0;
  int wrong_x = 0;
  int wrong_y = 0;
  int wrong_offset = 0;
  int decided = 0;
  int clocks = (CRZ_SECTOR_BITS + lanes - 1) / lanes;
  int latency = crz_model_fe_latency(lanes) + 8;
  int n;
  int i;
  int b;

  data = (uint8_t *)malloc(CRZ_DATA_BITS);
  c = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  x = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  y = (int8_t *)malloc(CRZ_SECTOR_BITS);
  for (i = 0; i < CRZ_DATA_BITS; i++)
    data[i] = (uint8_t)(next_random(&random) & 1u);
  crz_model_sector_code_bits(data, c);
  crz_model_precode(c, CRZ_SECTOR_BITS, x);
  crz_model_ideal_samples(x, CRZ_SECTOR_BITS, target, y);

  /* identity equalizer, detectors off */
  memset(&cfg, 0, sizeof(cfg));
  for (b = 0; b < 2; b++) {
    cfg.bank[b].eq_taps[3] = 128;
    memcpy(cfg.bank[b].target, target, sizeof(target));
    cfg.bank[b].ta_threshold = 255;
    cfg.bank[b].dc_shift = 4;
    cfg.bank[b].gain_default = 140;
  }
  live = crz_live_new(lanes);

  /* reset, idle, then one sector at lane 0 */
  for (n = 0; n < clocks + 40 + latency; n++) {
    int k0 = (n - 20) * lanes;

    memset(&in, 0, sizeof(in));
    in.rst_n = (uint8_t)(n >= 4);
    in.valid = (uint8_t)(n >= 20 && n < 20 + clocks);
    in.tag.start = (uint8_t)(n == 20);
    for (i = 0; i < lanes && in.valid; i++) {
      int k = k0 + i;
      in.adc[i] = (int8_t)(k < CRZ_SECTOR_BITS ? y[k] / 4 + dc : 0);
    }
    crz_live_step(live, &cfg, &in, &out);

    /* the gap before the gate loads the zone default of the next bank, and the start keeps it */
    if (n == 21 && out.gain_code != cfg.bank[0].gain_default)
      failures++;

    /* compare decisions and samples in bit order */
    if (out.dec.valid) {
      for (i = 0; i < lanes; i++) {
        int k = (n - 20 - latency) * lanes + i;
        if (k < 0 || k >= CRZ_SECTOR_BITS - 2)
          continue;
        decided++;
        if (out.dec.x[i] != x[k])
          wrong_x++;
        if (dc == 0 && out.dec.data[i] != y[k])
          wrong_y++;
      }
    }
    if (dc == 0 && out.dc_offset != 0)
      wrong_offset++;
    if (n == 20 + clocks && dc != 0 && abs(out.dc_offset - 4 * dc) > 1)
      wrong_offset++;
  }
  if (decided != CRZ_SECTOR_BITS - 2)
    failures++;
  printf("read model: live path %d lanes, ADC offset %d: %d bits, %d decision errors, %d sample errors, "
         "offset %s\n", lanes, dc, decided, wrong_x, wrong_y, wrong_offset ? "wrong" : "ok");
  failures += wrong_x + wrong_y + wrong_offset;

  crz_live_free(live);
  free(data);
  free(c);
  free(x);
  free(y);
  return failures;
}

static int check_format(int seed)
{
  uint32_t random = 0x27D4EB2Fu ^ (uint32_t)seed;
  crz_fmt_param param;
  crz_fmt_result result;
  uint8_t *data;
  uint8_t *c;
  uint8_t *x;
  uint8_t *erase;
  uint8_t *marks_erased;
  uint8_t *copy;
  int count;
  int lead;
  int shift = 3 + (int)(next_random(&random) % 40);
  int failures = 0;
  int k;
  int run;

  data = (uint8_t *)malloc(CRZ_DATA_BITS);
  c = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  x = (uint8_t *)calloc(CRZ_SECTOR_BITS + 200, 1);
  erase = (uint8_t *)calloc(CRZ_SECTOR_BITS + 200, 1);
  for (k = 0; k < CRZ_DATA_BITS; k++)
    data[k] = (uint8_t)(next_random(&random) & 1u);
  crz_model_sector_code_bits(data, c);
  crz_model_precode(c, CRZ_SECTOR_BITS, x + shift);
  count = CRZ_SECTOR_BITS + shift + 16;

  param.sync_max_distance = 3;
  param.sync_min_bits = 24;
  param.sync_early = 16;
  param.sync_late = 16;
  param.preamble_threshold = 40;

  /* nominal sector behind a few idle bits */
  crz_model_format_sector(x, erase, NULL, count, &param, 0, &result);
  if (result.preamble != shift + 40 || result.sync_a != shift + 191 || result.frame_start != shift + 360 ||
      result.result != CRZ_RESULT_GOOD || !result.has_data || result.range_count != 0)
    failures++;

  /* one target error event of 3 to 5 NRZ bits in either mark, the other mark erased */
  for (run = 3; run <= 5; run++) {
    int mark;
    for (mark = 0; mark < 2; mark++) {
      int start = shift + (mark ? CRZ_SYNC_B_OFFSET : CRZ_SYNC_A_OFFSET);
      int other = shift + (mark ? CRZ_SYNC_A_OFFSET : CRZ_SYNC_B_OFFSET);
      int end = start + 31;
      for (k = 0; k < 32; k++)
        erase[other + k] = 1;
      for (k = 0; k < run; k++)
        x[start + 7 + 2 * k] ^= 1;
      crz_model_format_sector(x, erase, NULL, count, &param, 0, &result);
      if ((mark ? result.sync_b : result.sync_a) != end || result.frame_start != shift + 360)
        failures++;
      for (k = 0; k < run; k++)
        x[start + 7 + 2 * k] ^= 1;
      memset(erase, 0, CRZ_SECTOR_BITS + 200);
    }
  }

  /* mark A erased, so mark B frames the sector */
  for (k = 0; k < 32; k++)
    erase[shift + CRZ_SYNC_A_OFFSET + k] = 1;
  crz_model_format_sector(x, erase, NULL, count, &param, 0, &result);
  if (result.sync_a != -1 || result.sync_b != shift + 383 || result.frame_start != shift + 360)
    failures++;

  /* a copy of mark B over a broken preamble and most of mark A, behind a late detection */
  memset(erase, 0, CRZ_SECTOR_BITS + 200);
  copy = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  memcpy(copy, c, CRZ_SECTOR_BITS);
  for (k = 0; k < CRZ_SYNC_A_OFFSET; k++)
    copy[k] = (uint8_t)(k % 5 == 4 ? copy[k - 1] : next_random(&random) & 1u);
  for (k = 0; k < 32; k++)
    copy[CRZ_SYNC_A_OFFSET - 10 + k] = c[CRZ_SYNC_B_OFFSET + k];
  memset(x, 0, CRZ_SECTOR_BITS + 200);
  crz_model_precode(copy, CRZ_SECTOR_BITS, x + shift);
  crz_model_format_sector(x, erase, NULL, count, &param, 0, &result);
  if (result.preamble <= shift + 191 || result.sync_a != -1 || result.sync_b != shift + 383 ||
      result.frame_start != shift + 360)
    failures++;
  crz_model_precode(c, CRZ_SECTOR_BITS, x + shift);
  free(copy);
  for (k = 0; k < 32; k++)
    erase[shift + CRZ_SYNC_A_OFFSET + k] = 1;

  /* both marks erased, so only a forced frame follows the detection */
  for (k = 0; k < 32; k++)
    erase[shift + CRZ_SYNC_B_OFFSET + k] = 1;
  crz_model_format_sector(x, erase, NULL, count, &param, 0, &result);
  if (result.sync_a != -1 || result.sync_b != -1 || result.frame_start != -1 ||
      result.result != CRZ_RESULT_SYNC_MISSED)
    failures++;
  crz_model_format_sector(x, erase, NULL, count, &param, CRZ_RETRY_FORCE_SYNC, &result);
  if (result.preamble != shift + 40 || result.frame_start != shift + 360 || result.result != CRZ_RESULT_GOOD)
    failures++;

  /* a lower threshold detects earlier, and the forced frame stays on the sector */
  param.preamble_threshold = 8;
  crz_model_format_sector(x, erase, NULL, count, &param, CRZ_RETRY_FORCE_SYNC, &result);
  if (result.preamble != shift + 8 || result.frame_start != shift + 360)
    failures++;
  param.preamble_threshold = 40;

  /* erased preamble bits ahead of the run flag the detection, so a forced frame goes to 360 */
  for (k = 20; k <= 60; k++)
    erase[shift + k] = 1;
  crz_model_format_sector(x, erase, NULL, count, &param, CRZ_RETRY_FORCE_SYNC, &result);
  if (result.preamble != shift + 101 || result.sync_a != -1 || result.sync_b != -1 ||
      result.frame_start != 360 || result.result != CRZ_RESULT_GOOD)
    failures++;

  /* twenty erased runs in the data: 15 ranges and one merged range */
  memset(erase, 0, CRZ_SECTOR_BITS + 200);
  for (run = 0; run < 20; run++)
    for (k = 0; k < 3; k++)
      erase[shift + CRZ_DATA_OFFSET + 100 * run + k] = 1;
  crz_model_format_sector(x, erase, NULL, count, &param, 0, &result);
  if (result.range_count != 16 || result.erased_bits != 60 || result.range_first[14] != 1400 ||
      result.range_last[14] != 1402 || result.range_first[15] != 1500 || result.range_last[15] != 1902)
    failures++;

  /* gate falls inside the frame */
  crz_model_format_sector(x, erase, NULL, shift + 20000, &param, 0, &result);
  if (result.result != CRZ_RESULT_GATE_ERROR || !result.captured_partial || result.has_data)
    failures++;

  /* a forced frame of a preamble at bit 0 or 1 stays on the sector in both read polarities */
  marks_erased = (uint8_t *)calloc(CRZ_SECTOR_BITS + 200, 1);
  for (lead = 0; lead < 2; lead++) {
    int negate;
    for (k = 0; k < 32; k++) {
      marks_erased[lead + CRZ_SYNC_A_OFFSET + k] = 1;
      marks_erased[lead + CRZ_SYNC_B_OFFSET + k] = 1;
    }
    for (negate = 0; negate < 2; negate++) {
      memset(x, 0, CRZ_SECTOR_BITS + 200);
      crz_model_precode(c, CRZ_SECTOR_BITS, x + lead);
      for (k = 0; k < CRZ_SECTOR_BITS + 200; k++)
        x[k] ^= (uint8_t)negate;
      crz_model_format_sector(x, marks_erased, NULL, CRZ_SECTOR_BITS + lead + 16, &param,
                              CRZ_RETRY_FORCE_SYNC, &result);
      if (result.frame_start != lead + 360 || result.result != CRZ_RESULT_GOOD)
        failures++;
    }
    memset(marks_erased, 0, CRZ_SECTOR_BITS + 200);
  }
  free(marks_erased);

  /* no marks at all, with and without forced sync */
  memset(x, 0, CRZ_SECTOR_BITS + 200);
  crz_model_format_sector(x, erase, NULL, count, &param, 0, &result);
  if (result.result != CRZ_RESULT_SYNC_MISSED || result.preamble != -1)
    failures++;
  crz_model_format_sector(x, erase, NULL, count, &param, CRZ_RETRY_FORCE_SYNC, &result);
  if (result.frame_start != 360)
    failures++;

  printf("read model: format framing and erasure ranges %s\n", failures ? "FAILED" : "ok");
  free(data);
  free(c);
  free(x);
  free(erase);
  return failures;
}

static int check_ldpc_decoder(uint32_t *random, const uint8_t *codeword)
{
  int8_t *llr = (int8_t *)malloc(CRZ_LDPC_N);
  int8_t *ext = (int8_t *)malloc(CRZ_LDPC_N);
  uint8_t *decision = (uint8_t *)malloc(CRZ_LDPC_N);
  crz_ldpc_result result;
  int failures = 0;
  int wrong;
  int flips = 0;
  int k;

  /* noiseless codeword: one iteration, nothing corrected */
  for (k = 0; k < CRZ_LDPC_N; k++)
    llr[k] = (int8_t)(codeword[k] ? -20 : 20);
  crz_model_ldpc_decode(llr, 8, 0, decision, ext, &result);
  if (!result.syndrome_ok || result.iterations != 1 || result.layers != 15 || result.corrected_bits != 0)
    failures++;
  printf("read model: LDPC noiseless: %d layers, %d iterations, syndrome %d\n", result.layers,
         result.iterations, result.syndrome_ok);

  /* stop during the load gives the channel decisions */
  crz_model_ldpc_decode_layers(llr, 8, 0, decision, ext, &result);
  if (result.syndrome_ok || result.iterations != 0 || memcmp(decision, codeword, CRZ_LDPC_N) != 0)
    failures++;

  /* a 128-bit erased burst and weak random errors */
  for (k = 0; k < 128; k++)
    llr[CRZ_LDPC_SHORTEN + 7000 + k] = 0;
  for (k = 0; k < CRZ_LDPC_N; k += 97) {
    if (k >= CRZ_LDPC_SHORTEN && (next_random(random) & 3u) == 0) {
      llr[k] = (int8_t)(codeword[k] ? 3 : -3);
      flips++;
    }
  }
  crz_model_ldpc_decode(llr, 8, 0, decision, ext, &result);
  wrong = 0;
  for (k = 0; k < CRZ_LDPC_N; k++)
    wrong += decision[k] != codeword[k];
  if (!result.syndrome_ok || wrong != 0 || crz_model_ldpc_syndrome_weight(decision) != 0)
    failures++;
  printf("read model: LDPC erased burst and %d flips: %d iterations, %d corrected, %d wrong %s\n", flips,
         result.iterations, result.corrected_bits, wrong, failures ? "FAILED" : "ok");

  /* hopeless word: cap reached, syndrome flag matches a full check */
  for (k = CRZ_LDPC_SHORTEN; k < CRZ_LDPC_N; k++)
    llr[k] = (int8_t)((int)(next_random(random) % 9) - 4);
  crz_model_ldpc_decode(llr, 3, 0, decision, ext, &result);
  if (result.syndrome_ok || result.iterations != 3 || crz_model_ldpc_syndrome_weight(decision) == 0)
    failures++;
  printf("read model: LDPC random word: %d iterations, syndrome %d\n", result.iterations, result.syndrome_ok);

  free(llr);
  free(ext);
  free(decision);
  return failures;
}

static int check_ldpc_encoder(int seed)
{
  uint32_t random = 0x165667B1u ^ (uint32_t)seed;
  uint8_t *codeword;
  int failures = 0;
  int weight;
  int k;

  /* random shortened word: zero syndrome, then one flipped bit */
  codeword = (uint8_t *)calloc(CRZ_LDPC_N, 1);
  for (k = CRZ_LDPC_SHORTEN; k < CRZ_LDPC_K; k++)
    codeword[k] = (uint8_t)(next_random(&random) & 1u);
  crz_model_ldpc_encode_ref(codeword);
  weight = crz_model_ldpc_syndrome_weight(codeword);
  if (weight != 0)
    failures++;
  codeword[CRZ_LDPC_K + 1000] ^= 1u;
  if (crz_model_ldpc_syndrome_weight(codeword) == 0)
    failures++;
  printf("read model: LDPC reference encoder and syndrome %s\n", failures ? "FAILED" : "ok");
  codeword[CRZ_LDPC_K + 1000] ^= 1u;
  failures += check_ldpc_decoder(&random, codeword);
  free(codeword);
  return failures;
}

static int check_sova_noisy(int seed)
{
  static const int8_t target[CRZ_TARGET_TAPS] = {2, 3, 1};
  uint32_t random = 0xC2B2AE35u ^ (uint32_t)seed;
  crz_sd_param param;
  uint8_t *c;
  uint8_t *erase;
  int8_t *frame;
  int8_t *llr;
  long right_sum = 0;
  long wrong_sum = 0;
  int wrong = 0;
  int failures = 0;
  int p;
  int k;

  c = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  erase = (uint8_t *)calloc(CRZ_FRAME_BITS, 1);
  frame = (int8_t *)malloc(CRZ_FRAME_BITS);
  llr = (int8_t *)malloc(CRZ_DATA_BITS);

  /* white noise of about 22 LSB RMS on the ideal samples */
  memset(&param, 0, sizeof(param));
  memcpy(param.g, target, sizeof(param.g));
  for (p = 0; p < CRZ_SD_PATTERNS; p++)
    param.np[p].weight = 64;
  param.llr_shift = 4;
  ideal_frame(&random, param.g, c, frame);
  for (k = 0; k < CRZ_FRAME_BITS; k++) {
    int noise = 0;
    int j;
    for (j = 0; j < 6; j++)
      noise += (int)(next_random(&random) % 31) - 15;
    frame[k] = (int8_t)crz_model_clamp(frame[k] + noise, -128, 127);
  }

  /* wrong decisions must carry lower reliability than right ones */
  crz_model_sova_sector(frame, erase, 0, &param, llr);
  for (k = 0; k < CRZ_DATA_BITS; k++) {
    int code = c[CRZ_DATA_OFFSET + k];
    int magnitude = llr[k] < 0 ? -llr[k] : llr[k];
    if ((code == 0) != (llr[k] > 0)) {
      wrong++;
      wrong_sum += magnitude;
    } else {
      right_sum += magnitude;
    }
  }
  if (wrong == 0 || wrong > CRZ_DATA_BITS / 20)
    failures++;
  else if (wrong_sum * (CRZ_DATA_BITS - wrong) >= right_sum * wrong)
    failures++;
  printf("read model: SOVA noisy sector: %d sign errors, mean |LLR| %.1f wrong, %.1f right %s\n", wrong,
         wrong ? (double)wrong_sum / wrong : 0.0, (double)right_sum / (CRZ_DATA_BITS - wrong),
         failures ? "FAILED" : "ok");

  free(c);
  free(erase);
  free(frame);
  free(llr);
  return failures;
}

static void default_zone(crz_read_zone *zone, const int8_t g[CRZ_TARGET_TAPS])
{
  int p;

  memset(zone, 0, sizeof(*zone));
  zone->live.eq_taps[3] = 128;
  zone->live.dc_shift = 8;
  zone->live.ta_threshold = 255;
  zone->live.guard_bits = 8;
  zone->live.dropout_length = 16;
  zone->live.gain_default = 128;
  memcpy(zone->live.target, g, CRZ_TARGET_TAPS);
  memcpy(zone->sd.g, g, CRZ_TARGET_TAPS);
  for (p = 0; p < CRZ_SD_PATTERNS; p++)
    zone->sd.np[p].weight = 64;
  zone->sd.llr_shift = 4;
  zone->fmt.sync_max_distance = 4;
  zone->fmt.sync_min_bits = 24;
  zone->fmt.preamble_threshold = 32;
  zone->fmt.sync_early = 8;
  zone->fmt.sync_late = 16;
  zone->cap_first = 4;
  zone->cap_second = 4;
  zone->cap_first_ext = 12;
  zone->cap_second_ext = 8;
}

static int check_chain(int seed, int lanes, int noise_span, int expect_iterations)
{
  static const int8_t g[CRZ_TARGET_TAPS] = {2, 3, 1};
  static const uint8_t no_precomp[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint32_t random = 0x2545F491u ^ (uint32_t)seed;
  uint32_t words[CRZ_SECTOR_WORDS];
  uint32_t read_words[CRZ_SECTOR_WORDS];
  crz_read_model *model;
  crz_read_zone zone;
  const crz_read_sector *sector;
  uint8_t *x;
  uint8_t *precomp;
  int8_t *y;
  int8_t adc[CRZ_MAX_LANES];
  int lead = 3 * lanes + 5;
  int clocks = (CRZ_SECTOR_BITS + lead + lanes - 1) / lanes + 4;
  int failures = 0;
  int crc_ok = 0;
  int n;
  int i;
  int k;

  x = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  precomp = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  y = (int8_t *)malloc(CRZ_SECTOR_BITS);

  /* written sector on an ideal target with uniform noise */
  for (k = 0; k < CRZ_SECTOR_WORDS; k++)
    words[k] = next_random(&random);
  crz_model_write_sector(words, no_precomp, 0, x, precomp);
  crz_model_ideal_samples(x, CRZ_SECTOR_BITS, g, y);

  default_zone(&zone, g);
  model = crz_read_model_new(lanes);
  crz_read_model_set_zone(model, 0, &zone);
  for (n = 0; n < clocks + 60; n++) {
    int valid = n >= 10 && n < 10 + clocks;
    for (i = 0; i < lanes; i++) {
      k = (n - 10) * lanes + i - lead;
      adc[i] = 0;
      if (k >= 0 && k < CRZ_SECTOR_BITS)
        adc[i] = (int8_t)(y[k] / 4);
      if (noise_span > 0)
        adc[i] = (int8_t)crz_model_clamp(adc[i] + (int)(next_random(&random) % (2 * noise_span + 1)) - noise_span,
                                         -32, 31);
    }
    crz_read_model_clock(model, n >= 2, 0, valid, n == 10, 0, 0, adc, 0);
  }

  /* one GOOD sector framed at the right bit, carrying the written words */
  sector = crz_read_model_peek(model);
  if (sector == 0) {
    failures++;
  } else {
    crc_ok = crz_model_sector_words(sector->codeword, read_words);
    if (sector->frame_start != lead + CRZ_FRAME_OFFSET || sector->result != CRZ_RESULT_GOOD ||
        !sector->syndrome_ok || !crc_ok || memcmp(words, read_words, sizeof(words)) != 0)
      failures++;
    if (expect_iterations >= 0 && sector->local_iters != expect_iterations)
      failures++;
    if (expect_iterations < 0 && sector->corrected_bits == 0)
      failures++;
    printf("read model: chain %d lanes, noise +-%d: frame at %d, result %d, %d iterations, %d corrected, "
           "CRC %s, data %s %s\n", lanes, noise_span, sector->frame_start, sector->result, sector->local_iters,
           sector->corrected_bits, crc_ok ? "ok" : "bad", memcmp(words, read_words, sizeof(words)) ? "wrong" : "ok",
           failures ? "FAILED" : "ok");
  }

  crz_read_model_free(model);
  free(x);
  free(precomp);
  free(y);
  return failures;
}

static int check_channel(int seed, int lanes)
{
  static const uint8_t no_precomp[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static const int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  uint32_t random = 0x68E31DA4u ^ (uint32_t)seed;
  uint32_t zone_words[CRZ_ZONE_WORDS];
  uint32_t words[CRZ_SECTOR_WORDS];
  uint32_t read_words[CRZ_SECTOR_WORDS];
  crz_read_zone zone;
  crz_read_model *model;
  const crz_read_sector *sector;
  crz_chan_param param;
  crz_chan *chan;
  uint8_t *nrz;
  uint8_t *precomp;
  double analog[CRZ_MAX_LANES];
  int8_t adc[CRZ_MAX_LANES];
  int clocks = (CRZ_SECTOR_BITS + lanes - 1) / lanes + 5;
  int failures = 0;
  int n;
  int k;

  nrz = (uint8_t *)malloc(CRZ_SECTOR_BITS);
  precomp = (uint8_t *)malloc(CRZ_SECTOR_BITS);

  /* equalizer for the reference channel */
  if (crz_model_design_zone(2.0, 23.0, target, seed, zone_words) < 0)
    failures++;
  crz_model_zone_unpack(zone_words, 0, &zone);
  model = crz_read_model_new(lanes);
  crz_read_model_set_zone(model, 0, &zone);

  /* one written sector read back at 23 dB and user density 2.0 */
  crz_chan_default(&param);
  param.user_density = 2.0;
  param.snr_db = 23.0;
  chan = crz_chan_new(&param, 1 << 17, lanes, (uint64_t)seed);
  for (k = 0; k < CRZ_SECTOR_WORDS; k++)
    words[k] = next_random(&random);
  crz_model_write_sector(words, no_precomp, 0, nrz, precomp);
  crz_chan_write_ptr(chan, 1000, CRZ_SECTOR_BITS, nrz, precomp);
  crz_chan_read_begin_ptr(chan, 1000 - 5 * lanes);
  for (n = 0; n < clocks + 60; n++) {
    crz_chan_clock_ptr(chan, 128, 0, analog, adc);
    crz_read_model_clock(model, 1, 0, n < clocks, n == 0, 0, 0, adc, 0);
  }

  sector = crz_read_model_peek(model);
  if (sector == 0 || !sector->has_data) {
    failures++;
  } else {
    int crc_ok = crz_model_sector_words(sector->codeword, read_words);
    if (sector->result != CRZ_RESULT_GOOD || !crc_ok || memcmp(words, read_words, sizeof(words)) != 0)
      failures++;
    printf("read model: channel sector at 23 dB, %d lanes: frame at %d, result %d, %d iterations, %d corrected %s\n",
           lanes, sector->frame_start, sector->result, sector->local_iters, sector->corrected_bits,
           failures ? "FAILED" : "ok");
  }

  crz_chan_free(chan);
  crz_read_model_free(model);
  free(nrz);
  free(precomp);
  return failures;
}

int crz_model_read_selfcheck(int seed)
{
  int failures = 0;

  printf("read model: self-check, seed %d\n", seed);
  failures += check_position_map();
  failures += check_reduced_map();
  failures += check_crc();
  failures += check_sova_ideal(seed);
  failures += check_sova_noisy(seed);
  failures += check_format(seed);
  failures += check_ldpc_encoder(seed);
  failures += check_chain(seed, 8, 0, 1);
  failures += check_chain(seed, 4, 1, 1);
  failures += check_chain(seed, 8, 7, -1);
  failures += check_channel(seed, 8);
  failures += check_channel(seed, 4);
  failures += check_live_ideal(seed, 8, 0);
  failures += check_live_ideal(seed, 4, 0);
  failures += check_live_ideal(seed, 8, 2);
  failures += check_live_ideal(seed, 4, -1);
  printf("read model: %d failures\n", failures);
  return failures;
}
