/* Read channel model from ADC port to sector results */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"

#define CHAIN_HANDLES 4
#define CHAIN_QUEUE 64

struct crz_read_model {
  int lanes;
  crz_live *live;
  crz_live_cfg cfg;
  crz_read_zone zone[2];
  int32_t loops[3];

  /* decisions of the gate in progress */
  int in_gate;
  int count;
  int gate_bank;
  int gate_retry;
  uint8_t *x;
  uint8_t *erase;
  int8_t *y;

  /* sectors in gate order */
  int seq;
  int retained;
  crz_read_sector queue[CHAIN_QUEUE];
  int head;
  int tail;
};

static crz_read_model *chain_handles[CHAIN_HANDLES];

crz_read_model *crz_read_model_new(int lanes)
{
  crz_read_model *model = (crz_read_model *)calloc(1, sizeof(crz_read_model));

  model->lanes = lanes;
  model->live = crz_live_new(lanes);
  model->x = (uint8_t *)malloc(CRZ_FORMAT_MAX_BITS);
  model->erase = (uint8_t *)malloc(CRZ_FORMAT_MAX_BITS);
  model->y = (int8_t *)malloc(CRZ_FORMAT_MAX_BITS);
  return model;
}

void crz_read_model_free(crz_read_model *model)
{
  crz_live_free(model->live);
  free(model->x);
  free(model->erase);
  free(model->y);
  free(model);
}

void crz_read_model_set_zone(crz_read_model *model, int bank, const crz_read_zone *zone)
{
  model->zone[bank & 1] = *zone;
  model->cfg.bank[bank & 1] = zone->live;
}

void crz_read_model_set_retained(crz_read_model *model, int retained)
{
  model->retained = retained;
}

/* Decode a framed sector and fill its expected result */
void crz_model_decode_frame(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                            const crz_read_zone *zone, int retry, int global_iters, int stop_layers,
                            crz_read_sector *sector)
{
  int8_t *data_llr = (int8_t *)malloc(CRZ_DATA_BITS);
  int8_t *channel = (int8_t *)malloc(CRZ_LDPC_N);
  int8_t *ext = (int8_t *)malloc(CRZ_LDPC_N);
  int8_t *apriori = (int8_t *)calloc(CRZ_FRAME_BITS, 1);
  uint8_t *decision = (uint8_t *)malloc(CRZ_LDPC_N);
  crz_ldpc_result first;
  crz_ldpc_result final;
  int cap_first = retry == CRZ_RETRY_EXTENDED ? zone->cap_first_ext : zone->cap_first;
  int cap_second = retry == CRZ_RETRY_EXTENDED ? zone->cap_second_ext : zone->cap_second;
  int d;

  /* first pass */
  crz_model_sova_sector(y, erase, 0, &zone->sd, data_llr);
  crz_model_data_to_llr_buffer(data_llr, channel);
  crz_model_ldpc_decode_layers(channel, cap_first, global_iters < 2 ? stop_layers : -1, decision, ext, &first);
  final = first;

  /* replay with the extrinsic as a-priori input, then the second pass */
  if (global_iters == 2 && !first.syndrome_ok) {
    for (d = 0; d < CRZ_DATA_BITS; d++)
      apriori[CRZ_FRAME_LEAD + d] = ext[crz_model_data_to_codeword(d)];
    crz_model_sova_sector(y, erase, apriori, &zone->sd, data_llr);
    crz_model_data_to_llr_buffer(data_llr, channel);
    crz_model_ldpc_decode_layers(channel, cap_second, stop_layers, decision, ext, &final);
  }

  sector->has_data = 1;
  sector->syndrome_ok = final.syndrome_ok;
  sector->global_iters = global_iters == 2 && !first.syndrome_ok ? 2 : 1;
  sector->local_iters = final.iterations;
  sector->first_iters = first.iterations;
  sector->corrected_bits = final.corrected_bits > 65535 ? 65535 : final.corrected_bits;
  memcpy(sector->codeword, decision, CRZ_LDPC_N);

  free(data_llr);
  free(channel);
  free(ext);
  free(apriori);
  free(decision);
}

static void close_gate(crz_read_model *model)
{
  const crz_read_zone *zone = &model->zone[model->gate_bank & 1];
  crz_read_sector *sector;
  crz_fmt_result format;

  if (model->tail - model->head >= CHAIN_QUEUE)
    return;
  sector = &model->queue[model->tail % CHAIN_QUEUE];
  memset(sector, 0, sizeof(*sector));
  sector->seq = model->seq & 0xFFFF;
  sector->zone = zone->zone;
  sector->bits = model->count;
  model->seq++;

  /* framing */
  crz_model_format_sector(model->x, model->erase, model->count, &zone->fmt, model->gate_retry, &format);
  sector->frame_start = format.frame_start;
  sector->sync_a = format.sync_a;
  sector->sync_b = format.sync_b;
  sector->result = format.result;
  if (format.has_data) {
    sector->erased_bits = format.erased_bits;
    memcpy(sector->frame_y, model->y + format.frame_start, CRZ_FRAME_BITS);
    memcpy(sector->frame_erase, model->erase + format.frame_start, CRZ_FRAME_BITS);
    crz_model_decode_frame(sector->frame_y, sector->frame_erase, zone, model->gate_retry, 1, -1, sector);
    sector->result = sector->syndrome_ok ? CRZ_RESULT_GOOD : CRZ_RESULT_UNCORRECTABLE;
    if (!sector->syndrome_ok && !model->retained) {
      sector->retained = 1;
      model->retained = 1;
    }
  }
  model->tail++;
}

void crz_read_model_clock(crz_read_model *model, int rst_n, int chan_rst, int valid, int start, int bank,
                          int retry, const int8_t *adc, crz_live_output *out)
{
  crz_live_input in;
  crz_live_output local;
  int i;

  if (out == 0)
    out = &local;
  memset(&in, 0, sizeof(in));
  in.rst_n = (uint8_t)rst_n;
  in.valid = (uint8_t)valid;
  in.tag.start = (uint8_t)start;
  in.tag.bank = (uint8_t)(bank & 1);
  in.tag.zone = model->zone[bank & 1].zone;
  in.tag.retry = (uint8_t)retry;
  for (i = 0; i < model->lanes; i++)
    in.adc[i] = adc[i];
  model->cfg.chan_rst = (uint8_t)chan_rst;
  crz_live_step(model->live, &model->cfg, &in, out);
  model->loops[0] = out->gain_code;
  model->loops[1] = out->phase_code;
  model->loops[2] = out->freq;

  /* collect the decision stream of each gate */
  if (!rst_n) {
    model->seq = 0;
    model->retained = 0;
  }
  if (!rst_n || chan_rst) {
    model->in_gate = 0;
    return;
  }
  if (out->dec.valid) {
    if (out->dec.tag.start || !model->in_gate) {
      model->in_gate = 1;
      model->count = 0;
      model->gate_bank = out->dec.tag.bank;
      model->gate_retry = out->dec.tag.retry;
    }
    for (i = 0; i < model->lanes && model->count < CRZ_FORMAT_MAX_BITS; i++) {
      model->x[model->count] = out->dec.x[i];
      model->erase[model->count] = out->dec.erase[i];
      model->y[model->count] = (int8_t)out->dec.data[i];
      model->count++;
    }
  } else if (model->in_gate) {
    model->in_gate = 0;
    close_gate(model);
  }
}

int crz_read_model_pending(const crz_read_model *model)
{
  return model->tail - model->head;
}

const crz_read_sector *crz_read_model_peek(const crz_read_model *model)
{
  if (model->tail == model->head)
    return 0;
  return &model->queue[model->head % CHAIN_QUEUE];
}

void crz_read_model_pop(crz_read_model *model)
{
  if (model->tail != model->head)
    model->head++;
}

/* User words and CRC check of a decoded codeword */
int crz_model_sector_words(const uint8_t codeword[CRZ_LDPC_N], uint32_t words[CRZ_SECTOR_WORDS])
{
  uint8_t *u;
  uint32_t stored;
  int ok;
  int m;
  int i;

  u = (uint8_t *)malloc(CRZ_USER_BITS);
  for (m = 0; m < CRZ_MOD_WORDS; m++) {
    uint32_t code = 0;
    uint32_t word;

    /* recorded first is bit 16 */
    for (i = 0; i < CRZ_MOD_OUT_W; i++)
      code = (code << 1) | (codeword[CRZ_LDPC_SHORTEN + CRZ_MOD_OUT_W * m + i] & 1u);
    word = crz_wr_mod_decode(code);
    for (i = 0; i < CRZ_MOD_IN_W; i++)
      u[CRZ_MOD_IN_W * m + i] = (uint8_t)((word >> (15 - i)) & 1u);
  }
  crz_model_user_to_words(u, words, &stored);
  ok = crz_model_read_crc_ok(words, stored);
  free(u);
  return ok;
}

/* Handle interface for DPI */

int crz_read_open(int lanes)
{
  int h;

  for (h = 0; h < CHAIN_HANDLES; h++) {
    if (chain_handles[h] == 0) {
      chain_handles[h] = crz_read_model_new(lanes);
      return h;
    }
  }
  return -1;
}

void crz_read_close(int h)
{
  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return;
  crz_read_model_free(chain_handles[h]);
  chain_handles[h] = 0;
}

int crz_read_set_zone(int h, int bank, const uint32_t words[CRZ_ZONE_WORDS], int zone)
{
  crz_read_zone image;

  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  crz_model_zone_unpack(words, zone, &image);
  crz_read_model_set_zone(chain_handles[h], bank, &image);
  return 0;
}

int crz_read_clock(int h, int rst_n, int chan_rst, int valid, int start, int bank, int retry, const int8_t *adc)
{
  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  crz_read_model_clock(chain_handles[h], rst_n, chan_rst, valid, start, bank, retry, adc, 0);
  return crz_read_model_pending(chain_handles[h]);
}

int crz_read_loops(int h, int32_t state[3])
{
  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  memcpy(state, chain_handles[h]->loops, sizeof(chain_handles[h]->loops));
  return 0;
}

int crz_read_next(int h, uint32_t status[2], uint32_t words[CRZ_SECTOR_WORDS], int32_t info[8])
{
  const crz_read_sector *sector;
  uint64_t value;
  int crc_ok = 0;

  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  sector = crz_read_model_peek(chain_handles[h]);
  if (sector == 0)
    return 0;

  memset(words, 0, sizeof(uint32_t) * CRZ_SECTOR_WORDS);
  if (sector->has_data)
    crc_ok = crz_model_sector_words(sector->codeword, words);

  /* status word in the crz_status_t layout */
  value = (uint64_t)(sector->seq & 0xFFFF);
  value |= (uint64_t)(sector->zone & 15) << 16;
  value |= (uint64_t)(sector->has_data && !(sector->syndrome_ok && crc_ok) ? CRZ_RESULT_UNCORRECTABLE
                                                                            : sector->result)
           << 21;
  value |= (uint64_t)(sector->retained & 1) << 25;
  value |= (uint64_t)(sector->global_iters & 3) << 26;
  value |= (uint64_t)(sector->local_iters > 63 ? 63 : sector->local_iters) << 28;
  value |= (uint64_t)(sector->erased_bits & 0x3FFF) << 34;
  value |= (uint64_t)(sector->corrected_bits & 0xFFFF) << 48;
  status[0] = (uint32_t)value;
  status[1] = (uint32_t)(value >> 32);

  info[0] = sector->has_data;
  info[1] = sector->syndrome_ok;
  info[2] = crc_ok;
  info[3] = sector->frame_start;
  info[4] = sector->sync_a;
  info[5] = sector->sync_b;
  info[6] = sector->bits;
  info[7] = sector->first_iters;
  crz_read_model_pop(chain_handles[h]);
  return 1;
}

static int field(uint32_t word, int low, int width)
{
  return (int)((word >> low) & ((1u << width) - 1u));
}

static int signed_field(uint32_t word, int low, int width)
{
  int value = field(word, low, width);
  return value >= (1 << (width - 1)) ? value - (1 << width) : value;
}

void crz_model_zone_unpack(const uint32_t words[CRZ_ZONE_WORDS], int zone, crz_read_zone *image)
{
  int j;

  memset(image, 0, sizeof(*image));
  image->zone = (uint8_t)zone;

  /* front end, equalizer, target and loop defaults */
  image->live.dc_shift = (uint8_t)field(words[0], 0, 4);
  image->live.asym_coef = (int8_t)signed_field(words[0], 8, 8);
  image->live.ta_threshold = (uint8_t)field(words[0], 16, 8);
  image->live.dropout_threshold = (uint8_t)field(words[0], 24, 8);
  image->live.dropout_length = (uint8_t)field(words[1], 0, 5);
  image->live.guard_bits = (uint8_t)field(words[1], 8, 5);
  for (j = 0; j < CRZ_EQ_TAPS; j++)
    image->live.eq_taps[j] = (int16_t)signed_field(words[2 + j], 0, 10);
  image->live.lms_shift = (uint8_t)field(words[12], 0, 4);
  for (j = 0; j < CRZ_TARGET_TAPS; j++) {
    image->live.target[j] = (int8_t)signed_field(words[13], 4 * j, 4);
    image->sd.g[j] = image->live.target[j];
  }
  image->live.gain_default = (uint8_t)field(words[14], 0, 8);
  image->live.freq_default = signed_field(words[15], 0, 20);
  image->live.gain_acq_shift = (uint8_t)field(words[14], 8, 4);
  image->live.gain_trk_shift = (uint8_t)field(words[14], 12, 4);
  image->live.gain_acq_level = (uint16_t)field(words[14], 16, 13);
  image->live.kp_acq_shift = (uint8_t)field(words[16], 0, 4);
  image->live.ki_acq_shift = (uint8_t)field(words[16], 4, 4);
  image->live.kp_trk_shift = (uint8_t)field(words[16], 8, 4);
  image->live.ki_trk_shift = (uint8_t)field(words[16], 12, 4);

  /* noise predictors */
  for (j = 0; j < CRZ_SD_PATTERNS; j++) {
    image->sd.np[j].taps[0] = (int8_t)signed_field(words[17 + j], 0, 8);
    image->sd.np[j].taps[1] = (int8_t)signed_field(words[17 + j], 8, 8);
    image->sd.np[j].weight = (uint8_t)field(words[17 + j], 16, 8);
    image->sd.np[j].bias = (uint8_t)field(words[17 + j], 24, 8);
  }
  image->sd.llr_shift = (uint8_t)field(words[25], 0, 4);

  /* sync search and iteration caps */
  image->fmt.sync_max_distance = field(words[26], 0, 6);
  image->fmt.sync_min_bits = field(words[26], 8, 6);
  image->fmt.preamble_threshold = field(words[26], 16, 8);
  image->fmt.sync_early = field(words[27], 0, 8);
  image->fmt.sync_late = field(words[27], 8, 8);
  image->cap_first = field(words[28], 0, 6);
  image->cap_second = field(words[28], 8, 6);
  image->cap_first_ext = field(words[28], 16, 6);
  image->cap_second_ext = field(words[28], 24, 6);
  image->live.fmt = image->fmt;
}

/* Zone design for the test channel */

static uint32_t put_field(uint32_t word, int value, int low, int width)
{
  uint32_t mask = ((1u << width) - 1u) << low;
  return (word & ~mask) | (((uint32_t)value << low) & mask);
}

void crz_model_zone_defaults(uint32_t words[CRZ_ZONE_WORDS])
{
  int p;

  memset(words, 0, sizeof(uint32_t) * CRZ_ZONE_WORDS);
  words[0] = 0x00FF0008u;
  words[1] = 0x00000810u;
  words[5] = 0x00000080u;
  words[12] = 0x00000008u;
  words[13] = 0x00000121u;
  words[14] = 0x0EEE8480u;
  words[16] = 0x00005140u;
  for (p = 0; p < CRZ_SD_PATTERNS; p++)
    words[17 + p] = 0x00400000u;
  words[25] = 0x00000004u;
  words[26] = 0x00201804u;
  words[27] = 0x00001008u;
  words[28] = 0x080C0408u;
}

int crz_model_design_zone(double user_density, double snr_db, const int target[CRZ_TARGET_TAPS], int seed,
                          uint32_t words[CRZ_ZONE_WORDS])
{
  crz_float_cfg cfg;
  crz_float_result result;
  double scale;
  int i;

  crz_model_zone_defaults(words);

  /* least-squares equalizer and target from the floating-point channel */
  crz_float_default(&cfg);
  cfg.channel.user_density = user_density;
  cfg.channel.snr_db = snr_db;
  cfg.eq_taps = CRZ_EQ_TAPS;
  cfg.train_bits = 20000;
  cfg.bits = 1000;
  cfg.seed = (uint64_t)seed;
  for (i = 0; i < CRZ_TARGET_TAPS; i++)
    cfg.target[i] = target != 0 ? target[i] : 0;
  if (crz_float_run(&cfg, &result) != 0)
    return -1;

  /* tap j multiplies f(m + 3 - j), with f = 4 x ADC and ADC = adc_scale x readback */
  scale = 16.0 * 128.0 / (4.0 * cfg.channel.adc_scale);
  for (i = 0; i < CRZ_EQ_TAPS; i++) {
    int j = i + 3 - result.eq_delay;
    double tap = scale * result.eq[i];
    int value = (int)(tap < 0 ? tap - 0.5 : tap + 0.5);
    if (j < 0 || j >= CRZ_EQ_TAPS)
      continue;
    words[2 + j] = put_field(0, crz_model_clamp(value, -512, 511), 0, 10);
  }
  words[13] = put_field(0, result.target[0], 0, 4);
  words[13] = put_field(words[13], result.target[1], 4, 4);
  words[13] = put_field(words[13], result.target[2], 8, 4);
  return result.eq_delay;
}
