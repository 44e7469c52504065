/* Live read path model, clock by clock */

#include <stdlib.h>
#include <string.h>

#include "crz_model_read.h"

#define RING_BITS 4096
#define RING_CLOCKS 512
#define EQ_LAT 4
#define FDTS_LAT 4
#define OFFSET_LAT 3

struct crz_live {
  int lanes;
  int fe_latency;
  long clock;

  /* front-end input history, by bit */
  int8_t w[RING_BITS];
  uint8_t w_valid[RING_BITS];
  uint8_t w_erase[RING_BITS];
  uint8_t ta_hit[RING_BITS];
  uint8_t low[RING_BITS];
  uint8_t dropout_hit[RING_BITS];
  int16_t f[RING_BITS];

  /* front-end input history, by clock */
  uint8_t in_valid[RING_CLOCKS];
  crz_live_tag in_tag[RING_CLOCKS];
  uint8_t in_guard[RING_CLOCKS];
  uint8_t in_length[RING_CLOCKS];

  /* front-end output and equalizer input */
  crz_live_lanes fe_out[RING_CLOCKS];
  int16_t fe_taps[RING_CLOCKS][CRZ_EQ_TAPS];
  crz_lms lms;
  uint8_t previous_ta;
  uint8_t previous_dropout;

  /* equalizer output and FDTS input */
  crz_live_lanes eq_out[RING_CLOCKS];
  int8_t eq_target[RING_CLOCKS][CRZ_TARGET_TAPS];

  /* decisions */
  crz_live_lanes dec_out[RING_CLOCKS];
  uint8_t feedback[2];
  uint8_t start_open;

  /* loops */
  int32_t offset_acc;
  int32_t offset_hist[RING_CLOCKS];
  crz_loops loops;
};

static int ring_bit(long k)
{
  return (int)(((k % RING_BITS) + RING_BITS) % RING_BITS);
}

static int ring_clock(long n)
{
  return (int)(((n % RING_CLOCKS) + RING_CLOCKS) % RING_CLOCKS);
}

static int floor_div(long value, long divisor)
{
  long q = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0)))
    q--;
  return (int)q;
}

int crz_model_fe_latency(int lanes)
{
  return 3 + (lanes + 46) / lanes;
}

crz_live *crz_live_new(int lanes)
{
  crz_live *live = (crz_live *)calloc(1, sizeof(crz_live));

  live->lanes = lanes;
  live->fe_latency = crz_model_fe_latency(lanes);
  crz_live_reset(live);
  return live;
}

void crz_live_free(crz_live *live)
{
  free(live);
}

void crz_live_reset(crz_live *live)
{
  int lanes = live->lanes;
  long clock = live->clock;

  memset(live, 0, sizeof(crz_live));
  live->lanes = lanes;
  live->fe_latency = crz_model_fe_latency(lanes);
  live->clock = clock;
  crz_loops_reset(&live->loops);
}

/* Front-end conditioning of one sample */
static int condition(int w, int offset, int asym_coef)
{
  long u = 4 * w - offset;
  long q = (long)asym_coef * u * u;

  return crz_model_clamp((int)(u - floor_div(q + 8192, 16384)), -128, 127);
}

static void ingest(crz_live *live, const crz_live_cfg *cfg, const crz_live_input *in, int offset)
{
  const crz_live_bank *bank = &cfg->bank[in->tag.bank & 1];
  long n = live->clock;
  int slot = ring_clock(n);
  int i;
  int j;

  live->in_valid[slot] = in->valid;
  live->in_tag[slot] = in->tag;
  live->in_guard[slot] = (uint8_t)(bank->guard_bits > 16 ? 16 : bank->guard_bits);
  live->in_length[slot] = bank->dropout_length;

  for (i = 0; i < live->lanes; i++) {
    long k = n * live->lanes + i;
    int b = ring_bit(k);
    int w = in->valid ? in->adc[i] : 0;
    int sum = 0;
    int run = 1;

    live->w[b] = (int8_t)w;
    live->w_valid[b] = in->valid;
    live->w_erase[b] = (uint8_t)(in->valid && in->erase[i]);
    live->f[b] = (int16_t)condition(w, offset, bank->asym_coef);

    /* baseline jump over the last eight samples */
    for (j = 0; j < 8; j++)
      sum += live->w[ring_bit(k - j)];
    sum = floor_div(sum, 2);
    live->ta_hit[b] = (uint8_t)(in->valid && abs(sum) > bank->ta_threshold);

    /* run of low samples */
    live->low[b] = (uint8_t)(in->valid && abs(w) < bank->dropout_threshold);
    for (j = 0; j <= bank->dropout_length; j++)
      if (!live->low[ring_bit(k - j)])
        run = 0;
    live->dropout_hit[b] = (uint8_t)run;
  }
}

static void front_end_output(crz_live *live, crz_live_lanes *out, uint8_t *ta_flag, uint8_t *ta_event,
                             uint8_t *dropout_event)
{
  long c = live->clock - live->fe_latency;
  int slot = ring_clock(c);
  int guard = live->in_guard[slot];
  int length = live->in_length[slot];
  int i;

  memset(out, 0, sizeof(*out));
  *ta_flag = 0;
  *ta_event = 0;
  *dropout_event = 0;
  if (c < 0)
    return;

  out->valid = live->in_valid[slot];
  out->tag = live->in_tag[slot];
  for (i = 0; i < live->lanes; i++) {
    long m = c * live->lanes + i;
    int b = ring_bit(m);
    int ta = 0;
    int dropout = 0;
    long k;

    /* widen the hits by the guard bands */
    for (k = m - guard; k <= m + 7 + guard; k++)
      if (k >= 0 && live->ta_hit[ring_bit(k)])
        ta = 1;
    for (k = m - guard; k <= m + length + guard; k++)
      if (k >= 0 && live->dropout_hit[ring_bit(k)])
        dropout = 1;

    out->data[i] = live->f[b];
    out->erase[i] = (uint8_t)(live->w_valid[b] && (live->w_erase[b] || ta || dropout));

    /*
     * Only a valid lane carries a flag to ta_flag and the event pulses. The page leaves this open
     * for bits of invalid clocks that fall inside a widened hit.
     */
    ta = ta && live->w_valid[b];
    dropout = dropout && live->w_valid[b];
    if (ta)
      *ta_flag = 1;
    if (ta && !live->previous_ta)
      *ta_event = 1;
    if (dropout && !live->previous_dropout)
      *dropout_event = 1;
    live->previous_ta = (uint8_t)ta;
    live->previous_dropout = (uint8_t)dropout;
  }
}

static int fe_sample(const crz_live *live, long m, int16_t *taps)
{
  long c = floor_div(m, live->lanes);
  int slot = ring_clock(c);
  int lane = (int)(m - c * live->lanes);

  memcpy(taps, live->fe_taps[slot], sizeof(int16_t) * CRZ_EQ_TAPS);
  if (c < 0 || !live->fe_out[slot].valid)
    return 0;
  return live->fe_out[slot].data[lane];
}

static void equalizer_output(const crz_live *live, crz_live_lanes *out)
{
  long c = live->clock - EQ_LAT;
  int slot = ring_clock(c);
  int16_t taps[CRZ_EQ_TAPS];
  int i;
  int j;

  memset(out, 0, sizeof(*out));
  if (c < 0)
    return;

  out->valid = live->fe_out[slot].valid;
  out->tag = live->fe_out[slot].tag;
  for (i = 0; i < live->lanes; i++) {
    long m = c * live->lanes + i;
    long sum = 0;

    /* each product uses the taps of its own sample's clock */
    for (j = 0; j < CRZ_EQ_TAPS; j++) {
      int f = fe_sample(live, m + 3 - j, taps);
      sum += (long)taps[j] * f;
    }
    out->data[i] = (int16_t)crz_model_clamp(floor_div(sum + 64, 128), -128, 127);
    out->erase[i] = (uint8_t)(live->fe_out[slot].erase[i] && live->fe_out[slot].valid);
  }
}

static int eq_sample(const crz_live *live, long m)
{
  long c = floor_div(m, live->lanes);
  int slot = ring_clock(c);

  if (c < 0 || !live->eq_out[slot].valid)
    return 0;
  return live->eq_out[slot].data[m - c * live->lanes];
}

/* Maximum-metric decision of depth-2 FDTS, ties to the previous bit x1 */
static int fdts_decide(const int8_t g[CRZ_TARGET_TAPS], const int r[3], int x1, int x2)
{
  long best[2] = {0, 0};
  int found[2] = {0, 0};
  int path;
  int t;

  for (path = 0; path < 8; path++) {
    int a[5];
    long metric = 0;

    a[0] = 2 * x2 - 1;
    a[1] = 2 * x1 - 1;
    a[2] = (path & 4) ? 1 : -1;
    a[3] = (path & 2) ? 1 : -1;
    a[4] = (path & 1) ? 1 : -1;
    for (t = 0; t < 3; t++) {
      long level = 16 * (g[0] * a[t + 2] + g[1] * a[t + 1] + g[2] * a[t]);
      long error = r[t] - level;
      metric -= error * error;
    }
    if (!found[(path >> 2) & 1] || metric > best[(path >> 2) & 1]) {
      best[(path >> 2) & 1] = metric;
      found[(path >> 2) & 1] = 1;
    }
  }
  if (best[1] == best[0])
    return x1;
  return best[1] > best[0];
}

/* Track level ahead of a sector: the level of the best of the sixteen paths over samples d to
   d + 2, and on a tie the sign of the first nonzero sample of the clock's window. Returns -1, an
   open start, when the flat path is the best behind both levels or the window is all zero. */
static int fdts_level(const crz_live *live, const int8_t g[CRZ_TARGET_TAPS], long d)
{
  long best[2] = {0, 0};
  long flat[2] = {0, 0};
  int found[2] = {0, 0};
  int path;
  int t;
  int i;

  for (path = 0; path < 16; path++) {
    int level = (path >> 3) & 1;
    int a[5];
    long metric = 0;

    a[0] = 2 * level - 1;
    a[1] = a[0];
    a[2] = (path & 4) ? 1 : -1;
    a[3] = (path & 2) ? 1 : -1;
    a[4] = (path & 1) ? 1 : -1;
    for (t = 0; t < 3; t++) {
      long error = eq_sample(live, d + t) - 16 * (g[0] * a[t + 2] + g[1] * a[t + 1] + g[2] * a[t]);
      metric -= error * error;
    }
    if ((path & 7) == (level ? 7 : 0))
      flat[level] = metric;
    if (!found[level] || metric > best[level]) {
      best[level] = metric;
      found[level] = 1;
    }
  }
  if (flat[0] == best[0] && flat[1] == best[1])
    return -1;
  for (i = 0; i < live->lanes + 2; i++) {
    int r = eq_sample(live, d + i);
    if (r != 0)
      return best[1] != best[0] ? best[1] > best[0] : r > 0;
  }
  return -1;
}

/* Level told by the first sample of samples d to d + count - 1 whose magnitude reaches 16 |g|, g the
   first nonzero tap: after a flat track at level L the first transition reads -32 g a(L). A zero
   target takes the first nonzero sample. Returns -1 when no sample reaches it. */
static int fdts_scan(const crz_live *live, const int8_t g[CRZ_TARGET_TAPS], long d, int count)
{
  int first = 0;
  int bound;
  int m;
  int k;

  for (m = CRZ_TARGET_TAPS - 1; m >= 0; m--)
    if (g[m] != 0)
      first = g[m];
  bound = first == 0 ? 1 : 16 * abs(first);
  for (k = 0; k < count; k++) {
    int r = eq_sample(live, d + k);
    if (r >= bound || r <= -bound)
      return (r < 0) != (first < 0);
  }
  return -1;
}

static void fdts_output(crz_live *live, crz_live_lanes *out)
{
  long c = live->clock - FDTS_LAT;
  int slot = ring_clock(c);
  const crz_live_lanes *in = &live->eq_out[slot];
  int i;

  memset(out, 0, sizeof(*out));
  if (c < 0)
    return;

  out->valid = in->valid;
  out->tag = in->tag;
  if (!in->valid) {
    live->feedback[0] = 0;
    live->feedback[1] = 0;
    return;
  }

  /* start from the level of the window, or keep the start open until a transition shows */
  {
    const crz_live_lanes *next = &live->eq_out[ring_clock(c + 1)];
    int open = live->start_open;
    int level = 0;
    int scan;

    if (in->tag.start) {
      level = fdts_level(live, live->eq_target[slot], c * live->lanes);
      open = level < 0;
    }
    scan = fdts_scan(live, live->eq_target[slot], c * live->lanes,
                     (next->valid && next->tag.start) ? live->lanes : 2 * live->lanes);
    if (open && scan >= 0) {
      level = scan;
      out->restart = (uint8_t)!in->tag.start;
    }
    live->start_open = (uint8_t)(open && scan < 0);
    if (in->tag.start || open) {
      live->feedback[0] = (uint8_t)level;
      live->feedback[1] = (uint8_t)level;
    }
  }
  for (i = 0; i < live->lanes; i++) {
    long d = c * live->lanes + i;
    int r[3];
    int x;

    r[0] = eq_sample(live, d);
    r[1] = eq_sample(live, d + 1);
    r[2] = eq_sample(live, d + 2);
    x = fdts_decide(live->eq_target[slot], r, live->feedback[0], live->feedback[1]);
    live->feedback[1] = live->feedback[0];
    live->feedback[0] = (uint8_t)x;
    out->x[i] = (uint8_t)(live->start_open ? 0 : x);
    out->data[i] = in->data[i];
    out->erase[i] = (uint8_t)(in->erase[i] && in->valid);
  }
  if (live->start_open) {
    live->feedback[0] = 0;
    live->feedback[1] = 0;
  }
}

static void offset_update(crz_live *live, const crz_live_cfg *cfg, const crz_live_lanes *dec)
{
  const crz_live_bank *bank = &cfg->bank[dec->tag.bank & 1];
  long sum = 0;
  long taps = 0;
  long step;
  int sigma;
  int i;
  int j;

  if (!dec->valid || cfg->dc_freeze || dec->tag.retry == CRZ_RETRY_FROZEN)
    return;

  /* decision-directed error over the lanes, less the first two of a sector */
  for (i = 0; i < live->lanes; i++) {
    int a[3];

    for (j = 0; j < 3; j++) {
      int lane = i - j;
      int x;
      if (lane >= 0)
        x = dec->x[lane];
      else if (dec->restart)
        x = dec->x[0];
      else
        x = live->dec_out[ring_clock(live->clock - 1)].x[live->lanes + lane];
      a[j] = 2 * x - 1;
    }
    if (!dec->erase[i] && !(dec->tag.start && i < 2))
      sum += dec->data[i] - 16 * (bank->target[0] * a[0] + bank->target[1] * a[1] + bank->target[2] * a[2]);
  }
  for (j = 0; j < CRZ_EQ_TAPS; j++)
    taps += bank->eq_taps[j];
  sigma = taps > 0 ? 1 : (taps < 0 ? -1 : 0);

  /* integrate with saturation */
  step = (long)sigma * sum * (1L << (17 - (bank->dc_shift & 15)));
  step += live->offset_acc;
  if (step < -(1L << 27))
    step = -(1L << 27);
  if (step > (1L << 27) - 1)
    step = (1L << 27) - 1;
  live->offset_acc = (int32_t)step;
}

void crz_live_step(crz_live *live, const crz_live_cfg *cfg, const crz_live_input *in, crz_live_output *out)
{
  int slot = ring_clock(live->clock);
  uint8_t flag[CRZ_MAX_LANES];
  int offset;
  int i;

  memset(out, 0, sizeof(*out));
  if (!in->rst_n || cfg->chan_rst) {
    uint32_t phase = live->loops.phase;

    crz_live_reset(live);
    if (in->rst_n) {
      live->loops.phase = phase;
      crz_loops_chan_reset(&live->loops, live->lanes);
    }
    out->gain_code = (uint8_t)(live->loops.gain >> 12);
    out->phase_code = (uint8_t)(live->loops.phase >> 13);
    live->clock++;
    return;
  }

  /* offset seen by this clock's samples */
  offset = floor_div(live->offset_hist[ring_clock(live->clock - OFFSET_LAT)], 1L << 20);
  out->dc_offset = (int8_t)offset;

  /* front end */
  ingest(live, cfg, in, offset);
  front_end_output(live, &live->fe_out[slot], &out->ta_flag, &out->ta_event, &out->dropout_event);

  /* taps of this clock's samples */
  crz_lms_fe(&live->lms, cfg, &live->fe_out[slot], live->lanes, live->clock, out->taps, live->fe_taps[slot]);
  out->fe = live->fe_out[slot];

  /* equalizer */
  equalizer_output(live, &live->eq_out[slot]);
  memcpy(live->eq_target[slot], cfg->bank[live->eq_out[slot].tag.bank & 1].target, CRZ_TARGET_TAPS);
  out->eq = live->eq_out[slot];

  /* FDTS and the loops */
  fdts_output(live, &live->dec_out[slot]);
  out->dec = live->dec_out[slot];
  crz_lms_dec(&live->lms, cfg, &live->dec_out[slot], live->lanes, live->clock);
  offset_update(live, cfg, &live->dec_out[slot]);
  live->offset_hist[slot] = live->offset_acc;

  /* gain and timing loops, with the raw defect flags of this clock's samples */
  for (i = 0; i < live->lanes; i++) {
    int b = ring_bit(live->clock * live->lanes + i);
    flag[i] = (uint8_t)(!in->valid || live->w_erase[b] || live->ta_hit[b] || live->dropout_hit[b]);
  }
  crz_loops_step(&live->loops, live->lanes, live->clock, cfg, in, flag, &live->dec_out[slot], out);

  live->clock++;
}

/* Handle interface for DPI */

#define LIVE_HANDLES 8

static crz_live *live_handles[LIVE_HANDLES];
static crz_live_cfg live_cfgs[LIVE_HANDLES];

int crz_live_open(int lanes)
{
  int h;

  for (h = 0; h < LIVE_HANDLES; h++) {
    if (live_handles[h] == 0) {
      live_handles[h] = crz_live_new(lanes);
      memset(&live_cfgs[h], 0, sizeof(live_cfgs[h]));
      return h;
    }
  }
  return -1;
}

void crz_live_close(int h)
{
  if (h < 0 || h >= LIVE_HANDLES || live_handles[h] == 0)
    return;
  crz_live_free(live_handles[h]);
  live_handles[h] = 0;
}

void crz_live_bank_unpack(const int32_t image[CRZ_LIVE_BANK_WORDS], crz_live_bank *bank)
{
  int j;

  bank->dc_shift = (uint8_t)image[0];
  bank->asym_coef = (int8_t)image[1];
  bank->ta_threshold = (uint8_t)image[2];
  bank->dropout_threshold = (uint8_t)image[3];
  bank->dropout_length = (uint8_t)image[4];
  bank->guard_bits = (uint8_t)image[5];
  for (j = 0; j < CRZ_EQ_TAPS; j++)
    bank->eq_taps[j] = (int16_t)image[6 + j];
  for (j = 0; j < CRZ_TARGET_TAPS; j++)
    bank->target[j] = (int8_t)image[16 + j];
  bank->gain_default = (uint8_t)image[19];
  bank->freq_default = image[20];
  bank->lms_shift = (uint8_t)image[21];
  bank->held_tap = (uint8_t)image[22];
  for (j = 0; j < CRZ_EQ_TAPS; j++)
    bank->eq_amp[j] = (int8_t)image[23 + j];
}

int crz_live_set_bank(int h, int bank, const int32_t image[CRZ_LIVE_BANK_WORDS])
{
  if (h < 0 || h >= LIVE_HANDLES || live_handles[h] == 0 || bank < 0 || bank > 1)
    return -1;
  crz_live_bank_unpack(image, &live_cfgs[h].bank[bank]);
  return 0;
}

int crz_live_set_adapt(int h, int eq_adapt)
{
  if (h < 0 || h >= LIVE_HANDLES || live_handles[h] == 0)
    return -1;
  live_cfgs[h].eq_adapt = (uint8_t)(eq_adapt != 0);
  return 0;
}

static void pack_lanes(const crz_live_lanes *lanes, int32_t *word)
{
  int i;

  word[0] = lanes->valid;
  for (i = 0; i < CRZ_MAX_LANES; i++) {
    word[1 + i] = lanes->data[i];
    word[9 + i] = lanes->erase[i];
    word[17 + i] = lanes->x[i];
  }
  word[25] = lanes->tag.start;
  word[26] = lanes->tag.bank;
  word[27] = lanes->tag.zone;
  word[28] = lanes->tag.retry;
}

int crz_live_clock(int h, int rst_n, int chan_rst, int dc_freeze, int valid, const int32_t tag[4],
                   const int8_t adc[CRZ_MAX_LANES], const uint8_t erase[CRZ_MAX_LANES],
                   int32_t result[CRZ_LIVE_OUT_WORDS])
{
  crz_live_input in;
  crz_live_output out;
  crz_live *live;
  int i;

  if (h < 0 || h >= LIVE_HANDLES || live_handles[h] == 0)
    return -1;
  live = live_handles[h];
  live_cfgs[h].chan_rst = (uint8_t)chan_rst;
  live_cfgs[h].dc_freeze = (uint8_t)dc_freeze;

  memset(&in, 0, sizeof(in));
  in.rst_n = (uint8_t)rst_n;
  in.valid = (uint8_t)valid;
  in.tag.start = (uint8_t)tag[0];
  in.tag.bank = (uint8_t)tag[1];
  in.tag.zone = (uint8_t)tag[2];
  in.tag.retry = (uint8_t)tag[3];
  for (i = 0; i < live->lanes; i++) {
    in.adc[i] = adc[i];
    in.erase[i] = erase[i];
  }
  crz_live_step(live, &live_cfgs[h], &in, &out);

  /* flatten the outputs */
  pack_lanes(&out.fe, result);
  pack_lanes(&out.eq, result + 29);
  pack_lanes(&out.dec, result + 58);
  result[87] = out.ta_flag;
  result[88] = out.ta_event;
  result[89] = out.dropout_event;
  result[90] = out.dc_offset;
  result[91] = out.gain_code;
  result[92] = out.phase_code;
  result[93] = out.freq;
  for (i = 0; i < CRZ_EQ_TAPS; i++)
    result[94 + i] = out.taps[i];
  return 0;
}
