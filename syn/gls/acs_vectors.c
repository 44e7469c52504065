/* Soft-detector ACS gate-level test vectors */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model_read.h"

#define STATES 16
#define PATHS 64
#define BRANCHES 32
#define STEP_BM_BITS 14
#define RESET_CLOCKS 4
#define WINDOWS_PER_SECTOR 6
#define MAX_CLOCKS 16384

enum { KIND_IDEAL, KIND_NOISY, KIND_ERASED, KIND_REPLAY, KINDS };

typedef struct {
  int rst_n;
  int valid;
  int start;
  uint16_t bm[PATHS];
} clock_in;

typedef struct {
  int known;
  uint16_t pm[STATES];
  uint8_t survivor[STATES];
  uint16_t cand[PATHS];
} clock_out;

static uint64_t state;
static clock_in in[MAX_CLOCKS];
static clock_out out[MAX_CLOCKS];
static int clocks;

static int8_t frame_y[CRZ_FRAME_BITS];
static uint8_t frame_erase[CRZ_FRAME_BITS];
static int8_t frame_apriori[CRZ_FRAME_BITS];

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

static double gauss(void)
{
  double u1 = (double)draw_range(1, 1 << 30) / (double)(1 << 30);
  double u2 = (double)draw_range(0, 1 << 30) / (double)(1 << 30);

  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* Draw the detector parameters of a sector as the soft-detector unit test does */
static void pick_param(int kind, crz_sd_param *param)
{
  int p;

  if (kind == KIND_IDEAL) {
    param->g[0] = 2;
    param->g[1] = 3;
    param->g[2] = 1;
  } else {
    do {
      param->g[0] = (int8_t)draw_range(1, 4);
      param->g[1] = (int8_t)draw_range(0, 4);
      param->g[2] = (int8_t)draw_range(-2, 2);
    } while (param->g[0] + param->g[1] + abs(param->g[2]) > 7);
  }
  for (p = 0; p < CRZ_SD_PATTERNS; p++) {
    crz_sd_np_entry *entry = &param->np[p];

    if (kind == KIND_IDEAL) {
      entry->taps[0] = 0;
      entry->taps[1] = 0;
      entry->weight = 64;
      entry->bias = 0;
    } else {
      entry->taps[0] = (int8_t)draw_range(-50, 50);
      entry->taps[1] = (int8_t)draw_range(-30, 30);
      entry->weight = (uint8_t)draw_range(8, 255);
      entry->bias = (uint8_t)draw_range(0, 60);
      if (draw_range(0, 9) == 0)
        entry->taps[0] = draw_range(0, 1) ? 127 : -128;
    }
  }
  param->llr_shift = kind == KIND_IDEAL ? 4 : (uint8_t)draw_range(0, 15);
}

/* Fill a frame: mark tail, random data, alternating postamble, noise, erasures, a-priori */
static void make_frame(int kind, const crz_sd_param *param)
{
  static const uint32_t mark_tail = 0xADFD9Cu;
  uint8_t x[CRZ_FRAME_BITS];
  double sigma = kind == KIND_IDEAL ? 0.0 : 6.0 + draw_range(0, 14);
  int prev1 = 1;
  int prev2 = 1;
  int f;
  int span;

  for (f = 0; f < CRZ_FRAME_BITS; f++) {
    if (f < CRZ_FRAME_LEAD)
      x[f] = (uint8_t)((mark_tail >> (CRZ_FRAME_LEAD - 1 - f)) & 1u);
    else if (f < CRZ_FRAME_LEAD + CRZ_DATA_BITS)
      x[f] = (uint8_t)(draw() & 1);
    else
      x[f] = x[f - 1] ^ (uint8_t)((f - CRZ_FRAME_LEAD - CRZ_DATA_BITS) % 2);
  }
  for (f = 0; f < CRZ_FRAME_BITS; f++) {
    int level = 16 * (param->g[0] * (x[f] ? 1 : -1) + param->g[1] * (prev1 ? 1 : -1) +
                      param->g[2] * (prev2 ? 1 : -1));
    int sample = level + (int)floor(sigma * gauss() + 0.5);

    frame_y[f] = (int8_t)(sample > 127 ? 127 : (sample < -128 ? -128 : sample));
    frame_erase[f] = 0;
    frame_apriori[f] = kind == KIND_REPLAY ? (int8_t)draw_range(-32, 31) : 0;
    prev2 = prev1;
    prev1 = x[f];
  }

  /* erase both frame edges and spans of 1 to 160 bits */
  if (kind == KIND_ERASED) {
    for (span = 0; span < 40; span++) {
      int start = span == 0 ? 0 : (span == 1 ? CRZ_FRAME_BITS - 40 : draw_range(0, CRZ_FRAME_BITS - 1));
      int length = span < 2 ? 40 : (span == 2 ? 160 : draw_range(1, 30));

      for (f = start; f < start + length && f < CRZ_FRAME_BITS; f++) {
        frame_erase[f] = 1;
        frame_y[f] = (int8_t)draw_range(-128, 127);
      }
    }
  }
}

static clock_in *drive(int rst_n, int valid, int start)
{
  clock_in *c = &in[clocks++];
  int path;

  if (clocks > MAX_CLOCKS) {
    fprintf(stderr, "acs_vectors: more than %d clocks\n", MAX_CLOCKS);
    exit(1);
  }
  c->rst_n = rst_n;
  c->valid = valid;
  c->start = start;
  for (path = 0; path < PATHS; path++)
    c->bm[path] = (uint16_t)(draw() & ((1u << STEP_BM_BITS) - 1));
  return c;
}

/*
 * Feed the step metrics of one window, with random idle clocks. A reset inside the window
 * leaves the rest of it unknown, because the metric flops have no reset.
 */
static void run_window(int window, int kind, const crz_sd_param *param, int gap_percent, int reset_step)
{
  int start = CRZ_SD_PAYLOAD * window;
  const int8_t *y = frame_y + start;
  const uint8_t *erase = frame_erase + start;
  const int8_t *apriori = kind == KIND_REPLAY ? frame_apriori + start : NULL;
  int steps = crz_model_sova_window_length(window) / 2;
  int step;
  int n;

  for (step = 0; step < steps; step++) {
    int bm[2][BRANCHES];
    clock_in *c;
    int path;
    int i;
    int b;

    while (draw_range(0, 99) < gap_percent)
      drive(1, 0, draw() & 1);
    if (step == reset_step)
      for (n = 0; n < RESET_CLOCKS; n++)
        drive(0, 0, 0);

    for (i = 0; i < 2; i++)
      for (b = 0; b < BRANCHES; b++)
        bm[i][b] = crz_model_sova_branch_metric(window, 2 * step + i, b, y, erase, apriori, param);
    c = drive(1, 1, step == 0);
    for (path = 0; path < PATHS; path++) {
      int sum = bm[0][path & 31] + bm[1][path >> 1];

      if (sum < 0 || sum >= 1 << STEP_BM_BITS) {
        fprintf(stderr, "acs_vectors: window %d step %d path %d: step metric %d out of range\n",
                window, step, path, sum);
        exit(1);
      }
      c->bm[path] = (uint16_t)sum;
    }
  }
}

/*
 * Work out the outputs that each clock shows at its falling edge, with the add-compare-select
 * of the model: predecessor 4 (s mod 4) + q of state s on path 4 s + q, the wrapped 16-bit
 * comparison, and ties to the lowest predecessor.
 */
static void expect_outputs(void)
{
  clock_out now;
  int t;

  memset(&now, 0, sizeof(now));
  for (t = 0; t < clocks; t++) {
    const clock_in *c = &in[t];

    out[t] = now;
    if (!c->rst_n) {
      now.known = 0;
    } else if (c->valid) {
      clock_out next = now;
      int s;
      int q;

      for (s = 0; s < STATES; s++) {
        int winner = 0;

        for (q = 0; q < 4; q++) {
          uint16_t base = c->start ? 0 : now.pm[4 * (s % 4) + q];
          next.cand[4 * s + q] = (uint16_t)(base + c->bm[4 * s + q]);
        }
        for (q = 1; q < 4; q++)
          if ((uint16_t)(next.cand[4 * s + q] - next.cand[4 * s + winner]) >= 0x8000u)
            winner = q;
        next.pm[s] = next.cand[4 * s + winner];
        next.survivor[s] = (uint8_t)winner;
      }
      next.known = now.known || c->start;
      now = next;
    }
  }
}

/* Print count fields of width bits, highest index first, as one hex number */
static void print_field(const uint16_t *values, int count, int width)
{
  uint8_t packed[PATHS * 16 / 8];
  int bytes = (count * width + 7) / 8;
  int i;
  int bit;

  memset(packed, 0, sizeof(packed));
  for (i = 0; i < count; i++)
    for (bit = 0; bit < width; bit++)
      if ((values[i] >> bit) & 1)
        packed[(i * width + bit) / 8] |= (uint8_t)(1u << ((i * width + bit) % 8));
  putchar(' ');
  for (i = bytes - 1; i >= 0; i--)
    printf("%02x", packed[i]);
}

/* One line per clock: inputs, then the outputs expected at its falling edge */
static void write_vectors(void)
{
  int t;

  for (t = 0; t < clocks; t++) {
    const clock_in *c = &in[t];
    const clock_out *o = &out[t];
    uint16_t survivor[STATES];
    int s;

    for (s = 0; s < STATES; s++)
      survivor[s] = o->survivor[s];
    printf("%d %d %d", c->rst_n, c->valid, c->start);
    print_field(c->bm, PATHS, STEP_BM_BITS);
    printf(" %d", o->known);
    print_field(o->pm, STATES, 16);
    print_field(survivor, STATES, 2);
    print_field(o->cand, PATHS, 16);
    putchar('\n');
  }
}

int main(int argc, char **argv)
{
  int windows[KINDS] = {0, 0, 0, 0};
  int kind;
  int n;

  if (argc != 2) {
    fprintf(stderr, "usage: acs_vectors SEED\n");
    return 2;
  }
  state = 0x9e3779b97f4a7c15ull ^ (uint64_t)strtoull(argv[1], NULL, 0);

  /* hold reset, then idle with random metrics that must not be taken */
  for (n = 0; n < RESET_CLOCKS; n++)
    drive(0, 0, 0);
  for (n = 0; n < 8; n++)
    drive(1, 0, draw() & 1);

  /* first, last and random windows of one sector of each kind */
  for (kind = 0; kind < KINDS; kind++) {
    crz_sd_param param;
    int i;

    pick_param(kind, &param);
    make_frame(kind, &param);
    for (i = 0; i < WINDOWS_PER_SECTOR; i++) {
      int window = i == 0 ? 0 : (i == 1 ? CRZ_SD_WINDOWS - 1 : draw_range(1, CRZ_SD_WINDOWS - 2));
      int reset_step = kind == KIND_NOISY && i == 2 ? draw_range(10, 70) : -1;

      run_window(window, kind, &param, kind == KIND_REPLAY ? 15 : 3, reset_step);
      windows[kind]++;
    }
  }
  for (n = 0; n < 4; n++)
    drive(1, 0, 0);

  expect_outputs();
  write_vectors();
  fprintf(stderr, "acs_vectors: %d clocks, %d ideal, %d noisy, %d erased, %d replay windows\n", clocks,
          windows[KIND_IDEAL], windows[KIND_NOISY], windows[KIND_ERASED], windows[KIND_REPLAY]);
  return 0;
}
