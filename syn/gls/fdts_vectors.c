/* FDTS gate-level test vectors */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_LANES 8
#define LATENCY 4
#define SECTORS 60
#define RESET_CLOCKS 4
#define GATE_GAP_MIN 8
#define CHAN_RESET_CLOCKS 16
#define MAX_CLOCKS 16384

typedef struct {
  int rst_n;
  int chan_rst;
  int valid;
  int start;
  int bank;
  int tag;
  int data[MAX_LANES];
  int erase[MAX_LANES];
  int target[2][3];
} clock_in;

typedef struct {
  int valid;
  int x[MAX_LANES];
  int restart;
} clock_out;

static uint64_t state;
static clock_in in[MAX_CLOCKS];
static clock_out out[MAX_CLOCKS];
static int clocks;
static int lanes;

static uint32_t draw(void)
{
  state ^= state >> 12;
  state ^= state << 25;
  state ^= state >> 27;
  return (uint32_t)((state * 2685821657736338717ull) >> 32);
}

static int draw_range(int low, int high)
{
  return low + (int)(draw() % (uint32_t)(high - low + 1));
}

static int tap_value(int bits)
{
  return (bits & 8) ? bits - 16 : bits;
}

/* Pick a target; a legal one keeps the levels inside the sample width */
static void pick_target(int target[3], int legal)
{
  int sum;
  int m;

  do {
    sum = 0;
    for (m = 0; m < 3; m++) {
      target[m] = tap_value((int)(draw() & 15));
      sum += abs(target[m]);
    }
  } while (legal && (sum > 7 || target[0] == 0));

  /* a third of the legal targets are DC-free, whose flat tracks read zero */
  if (legal && draw_range(0, 2) == 0) {
    do {
      target[0] = draw_range(1, 3) * ((draw() & 1) ? 1 : -1);
      target[1] = draw_range(-3, 3);
      target[2] = -target[0] - target[1];
    } while (abs(target[0]) + abs(target[1]) + abs(target[2]) > 7);
  }
}

/* Maximum-metric decision over the eight look-ahead paths, ties to the previous bit */
static int decide(const int g[3], const int r[3], int older, int oldest)
{
  long best[2] = {0, 0};
  int found[2] = {0, 0};
  int path;
  int t;

  for (path = 0; path < 8; path++) {
    int a[5];
    long metric = 0;
    int root = (path >> 2) & 1;

    a[0] = oldest ? 1 : -1;
    a[1] = older ? 1 : -1;
    a[2] = (path & 4) ? 1 : -1;
    a[3] = (path & 2) ? 1 : -1;
    a[4] = (path & 1) ? 1 : -1;
    for (t = 0; t < 3; t++) {
      long error = r[t] - 16 * (g[0] * a[t + 2] + g[1] * a[t + 1] + g[2] * a[t]);
      metric -= error * error;
    }
    if (!found[root] || metric > best[root]) {
      best[root] = metric;
      found[root] = 1;
    }
  }
  if (best[1] == best[0])
    return older;
  return best[1] > best[0];
}

/* Level of the track ahead of a sector: the level of the best of the sixteen paths over the first
   three samples, and on a tie the sign of the first nonzero sample of the window. -1 leaves the
   start open, when the flat path is the best behind both levels or the window is all zero. */
static int start_level(const int g[3], const int window[MAX_LANES + 2])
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

    a[0] = level ? 1 : -1;
    a[1] = a[0];
    a[2] = (path & 4) ? 1 : -1;
    a[3] = (path & 2) ? 1 : -1;
    a[4] = (path & 1) ? 1 : -1;
    for (t = 0; t < 3; t++) {
      long error = window[t] - 16 * (g[0] * a[t + 2] + g[1] * a[t + 1] + g[2] * a[t]);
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
  for (i = 0; i < lanes + 2; i++)
    if (window[i] != 0)
      return best[1] != best[0] ? best[1] > best[0] : window[i] > 0;
  return -1;
}

/* Level told by the first of the samples whose magnitude reaches 16 times the first nonzero tap,
   or -1 when none does */
static int scan_level(const int g[3], const int *samples, int count)
{
  int first = g[0] != 0 ? g[0] : (g[1] != 0 ? g[1] : g[2]);
  int bound = first == 0 ? 1 : 16 * abs(first);
  int k;

  for (k = 0; k < count; k++)
    if (samples[k] >= bound || samples[k] <= -bound)
      return (samples[k] < 0) != (first < 0);
  return -1;
}

/* Drive one clock with the current targets */
static clock_in *drive(int rst_n, int chan_rst, int valid, int start, int bank, int target[2][3])
{
  clock_in *c = &in[clocks++];
  int i;

  if (clocks > MAX_CLOCKS) {
    fprintf(stderr, "fdts_vectors: more than %d clocks\n", MAX_CLOCKS);
    exit(1);
  }
  c->rst_n = rst_n;
  c->chan_rst = chan_rst;
  c->valid = valid;
  c->start = start;
  c->bank = bank;
  c->tag = (start << 8) | (bank << 7) | (int)(draw() & 0x7f);
  memcpy(c->target, target, sizeof(c->target));
  for (i = 0; i < lanes; i++) {
    c->data[i] = draw_range(-128, 127);
    c->erase[i] = draw_range(0, 15) == 0;
  }
  return c;
}

/* Run one sector of random, noiseless or noisy samples on the target of its bank */
static void run_sector(int kind, int bank, int length, int reset_inside, int target[2][3])
{
  const int *g = target[bank];
  int level = (draw() & 1) ? 1 : -1;
  int history[2] = {level, level};
  int reset_at = reset_inside ? 2 + draw_range(0, length - 4) : -1;
  int lead = (draw() & 1) ? draw_range(0, 3 * lanes) : 0;
  int gap_at = draw_range(0, 3) == 0 ? draw_range(1, 4) : -1;
  int n;
  int i;

  for (n = 0; n < length; n++) {
    int flush = reset_at >= 0 && n >= reset_at && n < reset_at + CHAN_RESET_CLOCKS;
    clock_in *c = drive(1, flush, n != gap_at, n == 0, bank, target);

    for (i = 0; i < lanes; i++) {
      int bit = n * lanes + i < lead ? level > 0 : (int)(draw() & 1);
      int level = 16 * (g[0] * (bit ? 1 : -1) + g[1] * history[1] + g[2] * history[0]);
      int value;

      history[0] = history[1];
      history[1] = bit ? 1 : -1;
      if (kind == 0)
        value = draw_range(-128, 127);
      else if (kind == 1)
        value = level;
      else
        value = level + draw_range(-24, 24);
      c->data[i] = value > 127 ? 127 : (value < -128 ? -128 : value);
    }
  }
}

/* Work out the outputs that each clock shows at its falling edge */
static void expect_outputs(void)
{
  int open = 0;
  int t;
  int k;
  int i;

  for (t = 0; t + LATENCY < clocks; t++) {
    const clock_in *root = &in[t];
    const clock_in *ahead = &in[t + 1];
    const clock_out *previous = &out[t + LATENCY - 1];
    clock_out *result = &out[t + LATENCY];
    const int *g = root->target[root->bank];
    int samples[2 * MAX_LANES + 2];
    int flushed = 0;
    int older;
    int oldest;
    int scan;

    for (k = 0; k < LATENCY; k++)
      if (!in[t + k].rst_n || in[t + k].chan_rst)
        flushed = 1;
    result->valid = root->valid && !flushed;
    result->restart = 0;
    memset(result->x, 0, sizeof(result->x));
    if (!result->valid) {
      if (root->valid || flushed)
        open = 0;
      continue;
    }

    /* samples of this clock and the next, zero when not valid */
    for (i = 0; i < 2 * lanes + 2; i++) {
      if (i < lanes)
        samples[i] = root->data[i];
      else
        samples[i] = (ahead->valid && i < 2 * lanes) ? ahead->data[i - lanes] : 0;
    }
    older = previous->valid ? previous->x[lanes - 1] : 0;
    oldest = previous->valid ? previous->x[lanes - 2] : 0;
    if (root->start) {
      older = start_level(g, samples);
      open = older < 0;
      oldest = older;
    }
    scan = scan_level(g, samples, (ahead->valid && ahead->start) ? lanes : 2 * lanes);
    if (open && scan >= 0) {
      older = scan;
      oldest = scan;
      result->restart = !root->start;
      open = 0;
    }
    if (open)
      continue;
    for (i = 0; i < lanes; i++) {
      result->x[i] = decide(g, &samples[i], older, oldest);
      oldest = older;
      older = result->x[i];
    }
  }
}

static uint64_t pack(const int *values, int count, int width)
{
  uint64_t word = 0;
  int i;

  for (i = count - 1; i >= 0; i--)
    word = (word << width) | ((uint64_t)values[i] & ((1ull << width) - 1));
  return word;
}

/* One line per clock: inputs, then the outputs expected at its falling edge */
static void write_vectors(void)
{
  int t;

  for (t = 0; t < clocks; t++) {
    const clock_in *c = &in[t];
    const clock_out *o = &out[t];
    const clock_in *root = t >= LATENCY ? &in[t - LATENCY] : NULL;
    int targets[6];
    int m;

    for (m = 0; m < 3; m++) {
      targets[m] = c->target[0][m];
      targets[3 + m] = c->target[1][m];
    }
    printf("%d %d %d %03x %06llx %016llx %02llx", c->rst_n, c->chan_rst, c->valid, c->tag,
           (unsigned long long)pack(targets, 6, 4), (unsigned long long)pack(c->data, lanes, 8),
           (unsigned long long)pack(c->erase, lanes, 1));
    if (o->valid && root != NULL)
      printf(" 1 %02llx %016llx %02llx %03x %d\n", (unsigned long long)pack(o->x, lanes, 1),
             (unsigned long long)pack(root->data, lanes, 8),
             (unsigned long long)pack(root->erase, lanes, 1), root->tag, o->restart);
    else
      printf(" 0 00 0 0 0 0\n");
  }
}

int main(int argc, char **argv)
{
  int target[2][3] = {{0}};
  int kinds[3] = {0, 0, 0};
  int sector;
  int n;

  if (argc != 3 || (atoi(argv[1]) != 4 && atoi(argv[1]) != 8)) {
    fprintf(stderr, "usage: fdts_vectors 4|8 SEED\n");
    return 2;
  }
  lanes = atoi(argv[1]);
  state = 0x9e3779b97f4a7c15ull ^ (uint64_t)strtoull(argv[2], NULL, 0);

  /* hold reset, then run sectors with gaps between them */
  pick_target(target[0], 1);
  pick_target(target[1], 1);
  for (n = 0; n < RESET_CLOCKS; n++)
    drive(0, 0, 0, 0, 0, target);
  for (sector = 0; sector < SECTORS; sector++) {
    int kind = draw_range(0, 2);
    int bank = (int)(draw() & 1);
    int gap = GATE_GAP_MIN + draw_range(0, 6);

    drive(1, 0, 0, 0, bank, target);
    pick_target(target[bank], kind != 0);
    for (n = 0; n < gap; n++)
      drive(1, 0, 0, 0, bank, target);
    kinds[kind]++;
    run_sector(kind, bank, 20 + draw_range(0, 80), sector % 7 == 3, target);
  }
  for (n = 0; n < LATENCY + 8; n++)
    drive(1, 0, 0, 0, 0, target);

  expect_outputs();
  write_vectors();
  fprintf(stderr, "fdts_vectors: %d lanes, %d clocks, %d random, %d noiseless, %d noisy sectors\n",
          lanes, clocks, kinds[0], kinds[1], kinds[2]);
  return 0;
}
