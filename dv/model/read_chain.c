/* Read channel model from ADC port to sector results */

#include <limits.h>
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crz_model.h"
#include "crz_ldpc_code.h"

#define CHAIN_HANDLES 4
#define CHAIN_QUEUE 64
#define CHAIN_LLR_SLOTS 3
#define CHAIN_APRIORI_SLOTS 2
#define CHAIN_OUTPUT_SLOTS 2
#define CHAIN_NEVER INT_MAX

/* Decoder job phases in clocks */
#define DEC_LOAD 154
#define DEC_ITERATION 442
#define DEC_SWITCH 41
#define DEC_TAIL 201
#define DEC_STOP_TO_DONE 160
#define DEC_WRITE_OUT 159
#define DEC_DONE_DELAY 4

/*
 * The first layer read issues DEC_FIRST_READ clocks after the modelled iteration start. The job
 * time of 355 + 442 n clocks puts it 157 clocks after the job is taken, because the last edge
 * is written 37 clocks after its read and 161 clocks before done_valid.
 */
#define DEC_FIRST_READ 3

/* Write-back of a layer begins this many clocks after its last edge is read */
#define DEC_WRITE_BACK 4

/* Read output, in clocks from the one that takes the descriptor */
#define OUT_FIFO_WORDS 24
#define OUT_PAIRS (CRZ_SECTOR_WORDS + 1)
#define OUT_TAKE_DELAY 2
#define OUT_FIRST_PAIR 6
#define OUT_PAIR_TO_PORT 19
#define OUT_STATUS_DELAY 2

/* Column 136 is read two columns ahead, when pair 994 starts, and free_valid follows 3 clocks later */
#define OUT_LAST_COLUMN_PAIR 994
#define OUT_SLOT_FREE_DELAY 3

/* Erase passes reserved on the one engine */
#define ERASE_RESERVED 16

/* Descriptor queue of the sector manager, without the entries at the read output */
#define DESC_ENTRIES 16

enum chain_stage {
  STAGE_LIVE,
  STAGE_READY,
  STAGE_DECODE,
  STAGE_REPLAY_WAIT,
  STAGE_REPLAY,
  STAGE_FINAL
};

typedef struct {
  int frame_delay;
  int frame_clocks;
  int live_latency;
  int deadline;
  int stop_margin;
  int replay;
  int replay_run;
  int min_decode;
  int ext_job_base;
  int ext_job_iteration;
} chain_timing;

typedef struct {
  crz_read_sector sector;
  crz_read_zone zone;
  int retry;
  int stage;
  int pass;
  int ready;
  int deadline;
  int stop;
  int llr_slot;
  int ap_slot;
  int out_slot;
  int write_ext;
  int layers;
  int cap;
  int8_t channel[CRZ_LDPC_N];
  int8_t ext[CRZ_LDPC_N];
  int8_t decoded[CRZ_LDPC_N];
} chain_entry;

typedef struct {
  chain_entry *entry;
  int taken;
  int iter_start;
  int iter_end;
  int done;
  int layers;
} chain_job;

struct crz_read_model {
  int lanes;
  chain_timing timing;
  crz_live *live;
  crz_live_cfg cfg;
  crz_read_zone zone[2];
  int32_t loops[3];
  int next_bank;
  int next_retry;
  int now;
  int tready;

  /* decisions of the gate in progress */
  int in_gate;
  int count;
  int gate_bank;
  int gate_retry;
  int gate_clock;
  uint8_t *x;
  uint8_t *erase;
  uint8_t *restart;
  int8_t *y;

  /* descriptors in gate order; entries from head to tail are not yet popped */
  int seq;
  chain_entry *queue;
  int head;
  int tail;

  /* shared resources */
  int llr_slots;
  chain_entry *llr_owner[CHAIN_LLR_SLOTS];
  int llr_free_clock[CHAIN_LLR_SLOTS];
  int ap_busy[CHAIN_APRIORI_SLOTS];
  int out_busy[CHAIN_OUTPUT_SLOTS];
  chain_entry *replay_entry;
  int replay_end;
  chain_job job[2];
  int jobs;

  /* read output */
  int out_next;
  int out_busy_sector;
  int out_taken;
  int out_started;
  int out_accepted;
  int out_status;
  int out_start_clock[OUT_PAIRS];

  /* erase engine */
  int erase_start[ERASE_RESERVED];
  int erase_end[ERASE_RESERVED];

  /* records dropped at a full descriptor queue */
  int status_lost;

  /* retained slot and re-decode */
  int retained;
  int retained_seq;
  chain_entry *kept;
  chain_entry *redecode;
  int redecode_running;

  /* final decoder pass of the last result popped, kept for crz_read_rerun */
  int8_t last_channel[CRZ_LDPC_N];
  int last_cap;
  int last_layers;
  int last_valid;
};

static crz_read_model *chain_handles[CHAIN_HANDLES];

/*
 * Print a schedule event with the model clock when CRZ_MODEL_TRACE is set. The decoder's own
 * timing is not visible at the top, so a stop that differs from the design is placed from this.
 */
static void chain_trace(const crz_read_model *model, const char *format, ...)
{
  static int enabled = -1;
  va_list args;

  if (enabled < 0)
    enabled = getenv("CRZ_MODEL_TRACE") != 0;
  if (!enabled)
    return;
  va_start(args, format);
  fprintf(stderr, "model %d: ", model->now);
  vfprintf(stderr, format, args);
  fputc('\n', stderr);
  va_end(args);
}

static void chain_timing_for(int lanes, chain_timing *timing)
{
  timing->frame_delay = lanes == 8 ? 48 : 84;
  timing->frame_clocks = (CRZ_FRAME_BITS + lanes - 1) / lanes;
  timing->live_latency = lanes == 8 ? 118 : 179;
  timing->deadline = lanes == 8 ? 14600 : 29200;
  timing->stop_margin = 600;
  timing->replay = lanes == 8 ? 5243 : 10085;
  timing->replay_run = timing->frame_clocks + (lanes == 8 ? 118 : 257) + 10;
  timing->min_decode = 900;
  timing->ext_job_base = 152;
  timing->ext_job_iteration = 540;
}

crz_read_model *crz_read_model_new(int lanes)
{
  crz_read_model *model = (crz_read_model *)calloc(1, sizeof(crz_read_model));
  int s;

  model->lanes = lanes;
  chain_timing_for(lanes, &model->timing);
  model->live = crz_live_new(lanes);
  model->x = (uint8_t *)malloc(CRZ_FORMAT_MAX_BITS);
  model->erase = (uint8_t *)malloc(CRZ_FORMAT_MAX_BITS);
  model->restart = (uint8_t *)malloc(CRZ_FORMAT_MAX_BITS);
  model->y = (int8_t *)malloc(CRZ_FORMAT_MAX_BITS);
  model->queue = (chain_entry *)calloc(CHAIN_QUEUE, sizeof(chain_entry));
  model->kept = (chain_entry *)calloc(1, sizeof(chain_entry));
  model->redecode = (chain_entry *)calloc(1, sizeof(chain_entry));
  model->tready = 1;
  model->out_busy_sector = 0;
  model->llr_slots = CHAIN_LLR_SLOTS;
  for (s = 0; s < CHAIN_LLR_SLOTS; s++)
    model->llr_free_clock[s] = INT_MIN;
  return model;
}

void crz_read_model_free(crz_read_model *model)
{
  crz_live_free(model->live);
  free(model->x);
  free(model->erase);
  free(model->restart);
  free(model->y);
  free(model->queue);
  free(model->kept);
  free(model->redecode);
  free(model);
}

void crz_read_model_set_zone(crz_read_model *model, int bank, const crz_read_zone *zone)
{
  model->zone[bank & 1] = *zone;
  model->cfg.bank[bank & 1] = zone->live;
}

void crz_read_model_set_next(crz_read_model *model, int bank, int retry)
{
  model->next_bank = bank & 1;
  model->next_retry = retry;
}

int crz_read_model_set_llr_slots(crz_read_model *model, int slots)
{
  if (slots < 1 || slots > CHAIN_LLR_SLOTS)
    return -1;
  model->llr_slots = slots;
  return 0;
}

void crz_read_model_set_retained(crz_read_model *model, int retained)
{
  model->retained = retained;
}

void crz_read_model_port(crz_read_model *model, int tready)
{
  model->tready = tready;
}

/* Detector pass and erasure pointers */

static void pointer_mask(const crz_read_ranges *ranges, uint8_t *masked)
{
  int r;
  int d;

  memset(masked, 0, CRZ_DATA_BITS);
  if (ranges == 0)
    return;
  for (r = 0; r < ranges->count && r < CRZ_ERASE_RANGES; r++) {
    int first = ranges->first[r] - CRZ_ERASE_GUARD;
    int last = ranges->last[r] + CRZ_ERASE_GUARD;

    if (first < 0)
      first = 0;
    if (last > crz_model_data_bits() - 1)
      last = crz_model_data_bits() - 1;
    for (d = first; d <= last; d++)
      masked[d] = 1;
  }
}

void crz_model_detect_pass(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                           const int8_t *ext, const crz_read_zone *zone, const crz_read_ranges *ranges,
                           int8_t channel[CRZ_LDPC_N])
{
  int8_t *data_llr = (int8_t *)malloc(CRZ_DATA_BITS);
  int8_t *apriori = (int8_t *)calloc(CRZ_FRAME_BITS, 1);
  uint8_t *masked = (uint8_t *)malloc(CRZ_DATA_BITS);
  int d;

  pointer_mask(ranges, masked);

  /* a-priori input in frame order, zero on pointed bits */
  if (ext != 0)
    for (d = 0; d < CRZ_DATA_BITS; d++)
      apriori[CRZ_FRAME_LEAD + d] = masked[d] ? 0 : ext[crz_model_data_to_codeword(d)];

  crz_model_sova_sector(y, erase, ext != 0 ? apriori : 0, &zone->sd, data_llr);
  for (d = 0; d < CRZ_DATA_BITS; d++)
    if (masked[d])
      data_llr[d] = 0;
  crz_model_data_to_llr_buffer(data_llr, channel);

  free(data_llr);
  free(apriori);
  free(masked);
}

static int cap_of(const crz_read_zone *zone, int retry, int pass)
{
  if (retry == CRZ_RETRY_EXTENDED)
    return pass == 1 ? zone->cap_first_ext : zone->cap_second_ext;
  return pass == 1 ? zone->cap_first : zone->cap_second;
}

static void take_result(crz_read_sector *sector, const crz_ldpc_result *result, const uint8_t *decision)
{
  sector->has_data = 1;
  sector->syndrome_ok = result->syndrome_ok;
  sector->local_iters = result->iterations;
  sector->corrected_bits = result->corrected_bits > 65535 ? 65535 : result->corrected_bits;
  memcpy(sector->codeword, decision, CRZ_LDPC_N);
}

void crz_model_decode_frame(const int8_t y[CRZ_FRAME_BITS], const uint8_t erase[CRZ_FRAME_BITS],
                            const crz_read_zone *zone, const crz_read_ranges *ranges, int retry, int global_iters,
                            int stop_layers, crz_read_sector *sector)
{
  int8_t *channel = (int8_t *)malloc(CRZ_LDPC_N);
  int8_t *ext = (int8_t *)malloc(CRZ_LDPC_N);
  uint8_t *decision = (uint8_t *)malloc(CRZ_LDPC_N);
  crz_ldpc_result first;
  crz_ldpc_result final;

  /* first pass */
  crz_model_detect_pass(y, erase, 0, zone, ranges, channel);
  crz_model_ldpc_decode_layers(channel, cap_of(zone, retry, 1), global_iters < 2 ? stop_layers : -1, decision, ext,
                               &first);
  final = first;

  /* replay with the extrinsic as a-priori input, then the second pass */
  if (global_iters == 2 && !first.syndrome_ok) {
    crz_model_detect_pass(y, erase, ext, zone, ranges, channel);
    crz_model_ldpc_decode_layers(channel, cap_of(zone, retry, 2), stop_layers, decision, ext, &final);
  }

  take_result(sector, &final, decision);
  sector->global_iters = global_iters == 2 && !first.syndrome_ok ? 2 : 1;
  sector->first_iters = first.iterations;

  free(channel);
  free(ext);
  free(decision);
}

/* Schedule of the sector manager, replay detector, decoder and read output */

/* Erase pass length: 2 clocks, and per range 8, 3 per column of each run and 1 for a parity run */
static int erase_length(const crz_read_ranges *ranges)
{
  uint8_t touched[CRZ_LDPC_COLS];
  int clocks = 2;
  int r;
  int d;
  int c;

  if (ranges->count == 0)
    return 0;
  for (r = 0; r < ranges->count && r < CRZ_ERASE_RANGES; r++) {
    int first = ranges->first[r] - CRZ_ERASE_GUARD;
    int last = ranges->last[r] + CRZ_ERASE_GUARD;
    int parity = 0;

    if (first < 0)
      first = 0;
    if (last > crz_model_data_bits() - 1)
      last = crz_model_data_bits() - 1;
    memset(touched, 0, sizeof(touched));
    for (d = first; d <= last; d++)
      touched[crz_model_data_to_codeword(d) / crz_model_ldpc_z()] = 1;
    clocks += 8;
    for (c = 0; c < CRZ_LDPC_COLS; c++) {
      clocks += 3 * touched[c];
      if (c >= CRZ_LDPC_INFO_COLS && touched[c])
        parity = 1;
    }
    clocks += parity;
  }
  return clocks;
}

/*
 * Reserve the first gap on the erase engine from the request on, and give the clock the pass
 * ends. The live pass is reserved ahead of its request, so a later request may fall before it.
 */
static int erase_pass(crz_read_model *model, int request, const crz_read_ranges *ranges)
{
  int length = erase_length(ranges);
  int start = request;
  int moved = 1;
  int free_entry = -1;
  int i;

  if (length == 0)
    return request;
  while (moved) {
    moved = 0;
    for (i = 0; i < ERASE_RESERVED; i++) {
      if (model->erase_end[i] <= model->now)
        continue;
      if (start < model->erase_end[i] && start + length > model->erase_start[i]) {
        start = model->erase_end[i];
        moved = 1;
      }
    }
  }
  for (i = 0; i < ERASE_RESERVED; i++)
    if (model->erase_end[i] <= model->now && (free_entry < 0 || model->erase_end[i] < model->erase_end[free_entry]))
      free_entry = i;
  if (free_entry >= 0) {
    model->erase_start[free_entry] = start;
    model->erase_end[free_entry] = start + length;
  }
  chain_trace(model, "erase pass requested %d from %d to %d", request, start, start + length);
  return start + length;
}

static chain_entry *entry_at(crz_read_model *model, int index)
{
  return &model->queue[index % CHAIN_QUEUE];
}

static void free_llr(crz_read_model *model, chain_entry *entry)
{
  if (entry->llr_slot >= 0) {
    model->llr_owner[entry->llr_slot] = 0;
    model->llr_free_clock[entry->llr_slot] = model->now;
    entry->llr_slot = -1;
  }
}

static void free_apriori(crz_read_model *model, chain_entry *entry)
{
  if (entry->ap_slot >= 0) {
    model->ap_busy[entry->ap_slot] = 0;
    entry->ap_slot = -1;
  }
}

static void free_output(crz_read_model *model, chain_entry *entry)
{
  if (entry->out_slot >= 0) {
    chain_trace(model, "output slot %d free seq %d", entry->out_slot, entry->sector.seq);
    model->out_busy[entry->out_slot] = 0;
    entry->out_slot = -1;
  }
}

static void keep_samples(crz_read_model *model, chain_entry *entry)
{
  *model->kept = *entry;
  model->retained = 1;
  model->retained_seq = entry->sector.seq;
  entry->sector.retained = 1;
}

static void finish(crz_read_model *model, chain_entry *entry)
{
  crz_read_sector *sector = &entry->sector;

  free_llr(model, entry);
  free_apriori(model, entry);
  entry->stage = STAGE_FINAL;
  sector->final = 1;
  sector->final_clock = model->now;
  if (entry == model->redecode)
    return;
  if (sector->has_data) {
    sector->result = sector->syndrome_ok ? CRZ_RESULT_GOOD : CRZ_RESULT_UNCORRECTABLE;
    if (!sector->syndrome_ok && !model->retained)
      keep_samples(model, entry);
  }
}

/* A live sector closed at its stop time without a decode */
static void close_unstarted(crz_read_model *model, chain_entry *entry)
{
  crz_read_sector *sector = &entry->sector;

  free_output(model, entry);
  sector->has_data = 0;
  sector->syndrome_ok = 0;
  sector->global_iters = 0;
  sector->local_iters = 0;
  sector->corrected_bits = 0;
  sector->result = CRZ_RESULT_UNCORRECTABLE;
  finish(model, entry);
}

/* The oldest captured sector without a final result */
static chain_entry *oldest_open(crz_read_model *model)
{
  int index;

  for (index = model->out_next; index < model->tail; index++) {
    chain_entry *entry = entry_at(model, index);
    if (entry->stage != STAGE_FINAL && entry->sector.has_data)
      return entry;
  }
  return 0;
}

static int free_output_slot(crz_read_model *model)
{
  int s;

  for (s = 0; s < CHAIN_OUTPUT_SLOTS; s++)
    if (!model->out_busy[s])
      return s;
  return -1;
}

static int output_allowed(crz_read_model *model, chain_entry *entry)
{
  chain_entry *oldest;
  int free_count = 0;
  int s;

  if (entry->out_slot >= 0)
    return 1;
  for (s = 0; s < CHAIN_OUTPUT_SLOTS; s++)
    free_count += !model->out_busy[s];
  if (free_count == 0)
    return 0;
  if (free_count == CHAIN_OUTPUT_SLOTS)
    return 1;
  oldest = oldest_open(model);
  return oldest == entry || (oldest != 0 && oldest->out_slot >= 0);
}

/* Both output slots held by final sectors that wait for the read-data port */
static int port_stalled(crz_read_model *model)
{
  int index;
  int held = 0;

  for (index = model->out_next; index < model->tail; index++) {
    chain_entry *entry = entry_at(model, index);
    if (entry->out_slot >= 0 && entry->stage == STAGE_FINAL)
      held++;
  }
  return held == CHAIN_OUTPUT_SLOTS;
}

static void plan_job(crz_read_model *model, int n)
{
  chain_job *job = &model->job[n];
  int load = job->taken;
  int start;

  /*
   * The younger job's load shares the LLR read port with the older job's load and write-out.
   * It waits for the older load, and a write-out that begins before it ends abandons it, so it
   * runs again from column 0 after the write-out.
   */
  if (n == 1) {
    const chain_job *older = &model->job[0];
    int out_first = older->done - DEC_DONE_DELAY - DEC_WRITE_OUT;
    int out_last = older->done - DEC_DONE_DELAY;

    if (load < older->taken + DEC_LOAD)
      load = older->taken + DEC_LOAD;
    if (load < out_last && load + DEC_LOAD > out_first)
      load = out_last;
  }
  start = load + DEC_LOAD;
  if (n == 1 && model->job[0].iter_end + DEC_SWITCH > start)
    start = model->job[0].iter_end + DEC_SWITCH;
  job->iter_start = start;
  job->iter_end = start + (job->layers * DEC_ITERATION + CRZ_LDPC_ROWS - 1) / CRZ_LDPC_ROWS;
  job->done = job->iter_end + DEC_TAIL;
}

static void start_job(crz_read_model *model, chain_entry *entry)
{
  crz_read_sector *sector = &entry->sector;
  chain_job *job = &model->job[model->jobs];
  const chain_timing *timing = &model->timing;
  uint8_t *decision = (uint8_t *)malloc(CRZ_LDPC_N);
  int cap = cap_of(&entry->zone, entry->retry, entry->pass);
  crz_ldpc_result result;
  int slot;

  /* reserve the output slot and decide the extrinsic write */
  if (entry->out_slot < 0) {
    slot = free_output_slot(model);
    model->out_busy[slot] = 1;
    entry->out_slot = slot;
  }
  if (entry->pass == 1 && entry != model->redecode) {
    int job_time = timing->ext_job_base + timing->ext_job_iteration * (cap < 1 ? 1 : cap);
    entry->write_ext = 0;
    for (slot = 0; slot < CHAIN_APRIORI_SLOTS; slot++) {
      if (!model->ap_busy[slot] &&
          (entry->stop == CHAIN_NEVER ||
           (long)model->now + job_time + timing->replay + timing->min_decode <= (long)entry->stop)) {
        model->ap_busy[slot] = 1;
        entry->ap_slot = slot;
        entry->write_ext = 1;
        break;
      }
    }
  }

  crz_model_ldpc_decode_layers(entry->channel, cap, -1, decision, entry->ext, &result);
  take_result(sector, &result, decision);
  sector->global_iters = entry->pass;
  if (entry->pass == 1)
    sector->first_iters = result.iterations;
  free(decision);

  job->entry = entry;
  job->taken = model->now;
  job->layers = result.layers;
  entry->layers = result.layers;
  entry->cap = cap;
  memcpy(entry->decoded, entry->channel, CRZ_LDPC_N);
  plan_job(model, model->jobs);
  chain_trace(model, "job seq %d pass %d place %d iterations %d to %d done %d layers %d stop %d", sector->seq, entry->pass,
              model->jobs, job->iter_start, job->iter_end, job->done, job->layers, entry->stop);
  if (entry->pass == 2)
    sector->second_budget = entry->stop == CHAIN_NEVER ? -1 : entry->stop - job->iter_start;
  entry->stage = STAGE_DECODE;
  model->jobs++;
}

/*
 * Layers completed by a stop seen the given number of clocks after the first layer read. The
 * layer in write-back is completed and the layers only read are dropped. A write-back waits
 * for the one before it, so a layer after a longer one begins a clock late.
 */
static int layers_written(int clocks)
{
  int layers = 0;
  int read_start = 0;
  int write_free = 0;
  int edge = 0;

  for (;;) {
    int row = crz_ldpc_layer_row[layers % CRZ_LDPC_ROWS];
    int length = 0;
    int write_start;

    if (edge == CRZ_LDPC_EDGES)
      edge = 0;
    while (edge < CRZ_LDPC_EDGES && crz_ldpc_edge_row[edge] == row) {
      edge++;
      length++;
    }

    write_start = read_start + length + DEC_WRITE_BACK;
    if (write_start < write_free)
      write_start = write_free;
    if (write_start > clocks)
      return layers;
    layers++;
    read_start += length;
    write_free = write_start + length;
  }
}

/* Stop a job at its sector's stop time */
static void stop_job(crz_read_model *model, int n)
{
  chain_job *job = &model->job[n];
  chain_entry *entry = job->entry;
  uint8_t *decision;
  crz_ldpc_result result;
  int layers;

  if (model->now < entry->stop || model->now >= job->iter_end)
    return;
  layers = model->now < job->iter_start ? 0 : layers_written(model->now - job->iter_start - DEC_FIRST_READ);
  if (layers >= job->layers)
    return;

  decision = (uint8_t *)malloc(CRZ_LDPC_N);
  crz_model_ldpc_decode_layers(entry->channel, cap_of(&entry->zone, entry->retry, entry->pass), layers, decision,
                               entry->ext, &result);
  take_result(&entry->sector, &result, decision);
  if (entry->pass == 1)
    entry->sector.first_iters = result.iterations;
  entry->sector.stopped = 1;
  entry->layers = layers;
  free(decision);

  job->layers = layers;
  if (model->now >= job->iter_start) {
    job->iter_end = model->now;
    job->done = model->now + DEC_STOP_TO_DONE;
  } else {
    job->iter_start = model->now;
    job->iter_end = model->now;
    job->done = (n == 1 && model->job[0].done > model->now ? model->job[0].done : model->now) + DEC_STOP_TO_DONE;
  }
  if (n == 0 && model->jobs == 2)
    plan_job(model, 1);
  chain_trace(model, "stop seq %d pass %d layers %d done %d", entry->sector.seq, entry->pass, layers, job->done);
}

static void end_job(crz_read_model *model)
{
  chain_entry *entry = model->job[0].entry;
  const chain_timing *timing = &model->timing;

  model->job[0] = model->job[1];
  model->jobs--;
  chain_trace(model, "end seq %d pass %d", entry->sector.seq, entry->pass);

  if (entry->sector.syndrome_ok || entry->pass == 2) {
    finish(model, entry);
    return;
  }
  if (entry->write_ext && !entry->sector.stopped &&
      (entry->stop == CHAIN_NEVER ||
       (long)model->now + timing->replay + timing->min_decode <= (long)entry->stop)) {
    entry->stage = STAGE_REPLAY_WAIT;
    entry->ready = erase_pass(model, model->now, &entry->sector.ranges);
    return;
  }
  finish(model, entry);
}

static void start_replay(crz_read_model *model, chain_entry *entry)
{
  int8_t *channel = (int8_t *)malloc(CRZ_LDPC_N);

  crz_model_detect_pass(entry->sector.frame_y, entry->sector.frame_erase, entry->ext, &entry->zone,
                        &entry->sector.ranges, channel);
  memcpy(entry->channel, channel, CRZ_LDPC_N);
  free(channel);
  model->replay_entry = entry;
  model->replay_end = model->now + model->timing.replay_run;
  chain_trace(model, "replay seq %d end %d", entry->sector.seq, model->replay_end);
  entry->stage = STAGE_REPLAY;
}

/* Waiting live entries, oldest first */
static chain_entry *next_waiting(crz_read_model *model, int *cursor)
{
  while (*cursor < model->tail) {
    chain_entry *entry = entry_at(model, (*cursor)++);
    if (entry->stage != STAGE_FINAL && entry->stage != STAGE_LIVE)
      return entry;
  }
  return 0;
}

static void cancel_redecode(crz_read_model *model);

static void schedule_step(crz_read_model *model)
{
  const chain_timing *timing = &model->timing;
  chain_entry *entry;
  chain_entry *best;
  int cursor;

  /* LLR slots that became full */
  for (cursor = model->out_next; cursor < model->tail; cursor++) {
    entry = entry_at(model, cursor);
    if (entry->stage == STAGE_LIVE && model->now >= entry->ready) {
      entry->stage = STAGE_READY;
      chain_trace(model, "ready seq %d pass %d", entry->sector.seq, entry->pass);
    }
  }

  /* decoder stop and done */
  for (cursor = 0; cursor < model->jobs; cursor++)
    if (model->job[cursor].entry != model->redecode)
      stop_job(model, cursor);
  while (model->jobs > 0 && model->now >= model->job[0].done)
    end_job(model);

  /* replay complete, then the erase pass of the LLR slot */
  if (model->replay_entry != 0 && model->replay_entry != model->redecode && model->now >= model->replay_end) {
    entry = model->replay_entry;
    model->replay_entry = 0;
    free_apriori(model, entry);
    entry->pass = 2;
    entry->stage = STAGE_LIVE;
    entry->ready = erase_pass(model, model->now, &entry->sector.ranges);
  }

  /* a stalled read-data port moves the times of ready jobs without an output slot */
  if (port_stalled(model)) {
    cursor = model->out_next;
    while ((entry = next_waiting(model, &cursor)) != 0) {
      if (entry->stage == STAGE_READY && entry->out_slot < 0) {
        entry->stop++;
        entry->deadline++;
      }
    }
  }

  /* waiting sectors at their stop time */
  cursor = model->out_next;
  while ((entry = next_waiting(model, &cursor)) != 0) {
    if ((entry->stage != STAGE_READY && entry->stage != STAGE_REPLAY_WAIT) || model->now < entry->stop)
      continue;
    if (entry->pass == 1 && entry->stage == STAGE_READY)
      close_unstarted(model, entry);
    else
      finish(model, entry);
  }

  /* replay detector, earliest deadline first */
  if (model->replay_entry == 0) {
    best = 0;
    cursor = model->out_next;
    while ((entry = next_waiting(model, &cursor)) != 0)
      if (entry->stage == STAGE_REPLAY_WAIT && model->now >= entry->ready &&
          (best == 0 || entry->deadline < best->deadline))
        best = entry;
    if (best != 0) {
      if (best->stop != CHAIN_NEVER && (long)model->now + timing->replay + timing->min_decode > (long)best->stop)
        finish(model, best);
      else
        start_replay(model, best);
    }
  }

  /* decoder, earliest deadline first among jobs that may take an output slot */
  while (model->jobs < 2) {
    best = 0;
    cursor = model->out_next;
    while ((entry = next_waiting(model, &cursor)) != 0)
      if (entry->stage == STAGE_READY && model->now < entry->stop && output_allowed(model, entry) &&
          (best == 0 || entry->deadline < best->deadline))
        best = entry;
    if (best == 0)
      break;
    start_job(model, best);
  }
}

/* Read output: descriptors in order, pairs paced by the FIFO room, one word per clock */
static void output_take(crz_read_model *model)
{
  chain_entry *entry;

  if (model->out_next >= model->tail)
    return;
  entry = entry_at(model, model->out_next);
  if (entry->stage != STAGE_FINAL)
    return;
  if (!entry->sector.has_data) {
    model->out_next++;
    return;
  }

  if (model->now < entry->sector.final_clock + OUT_TAKE_DELAY)
    return;
  model->out_busy_sector = 1;
  model->out_taken = model->now;
  model->out_started = 0;
  model->out_accepted = 0;
  model->out_status = CHAIN_NEVER;
  chain_trace(model, "output takes seq %d", entry->sector.seq);
}

static void output_step(crz_read_model *model)
{
  chain_entry *entry;
  int word;

  if (!model->out_busy_sector) {
    output_take(model);
    return;
  }
  entry = entry_at(model, model->out_next);

  /* start one pair while fewer than 24 started pairs have not left the port */
  if (model->out_started < OUT_PAIRS && model->now >= model->out_taken + OUT_FIRST_PAIR &&
      model->out_started - model->out_accepted < OUT_FIFO_WORDS) {
    model->out_start_clock[model->out_started] = model->now;
    model->out_started++;
    if (model->out_started == 1)
      chain_trace(model, "output first pair seq %d", entry->sector.seq);
  }

  /* return the slot once its last column has been read */
  if (model->out_started > OUT_LAST_COLUMN_PAIR && entry->out_slot >= 0 &&
      model->now >= model->out_start_clock[OUT_LAST_COLUMN_PAIR] + OUT_SLOT_FREE_DELAY)
    free_output(model, entry);

  /* send one word */
  word = model->out_accepted;
  if (word < CRZ_SECTOR_WORDS && word < model->out_started &&
      model->out_start_clock[word] + OUT_PAIR_TO_PORT <= model->now && model->tready) {
    model->out_accepted++;
    if (word == 0)
      chain_trace(model, "output first word seq %d", entry->sector.seq);
    if (model->out_accepted == CRZ_SECTOR_WORDS) {
      model->out_status = model->now + OUT_STATUS_DELAY;
      chain_trace(model, "output last word seq %d", entry->sector.seq);
    }
  }

  /* send the status, then take the next descriptor in the clock after */
  if (model->now >= model->out_status) {
    chain_trace(model, "output status seq %d", entry->sector.seq);
    model->out_busy_sector = 0;
    model->out_next++;
  }
}

/*
 * Entries in the manager's descriptor queue. The read output holds the oldest owed descriptor
 * once it is final, and the queue's output register the next one when that is final too.
 */
static int desc_queued(const crz_read_model *model)
{
  int owed = model->tail - model->out_next;
  int outside = 0;

  if (owed > 0 && model->queue[model->out_next % CHAIN_QUEUE].stage == STAGE_FINAL) {
    outside = 1;
    if (owed > 1 && model->queue[(model->out_next + 1) % CHAIN_QUEUE].stage == STAGE_FINAL)
      outside = 2;
  }
  return owed - outside;
}

/* Re-decode of the retained sector at the lowest priority */

static void cancel_redecode(crz_read_model *model)
{
  chain_entry *entry = model->redecode;
  int n;

  if (!model->redecode_running || entry->llr_slot < 0)
    return;
  for (n = 0; n < model->jobs; n++) {
    if (model->job[n].entry == entry) {
      if (n == 0)
        model->job[0] = model->job[1];
      model->jobs--;
      if (model->jobs == 1)
        plan_job(model, 0);
      break;
    }
  }
  if (model->replay_entry == entry)
    model->replay_entry = 0;
  free_llr(model, entry);
  free_apriori(model, entry);
  free_output(model, entry);
  entry->stage = STAGE_LIVE;
  entry->pass = 1;
  entry->sector.stopped = 0;
}

static int live_ready(crz_read_model *model)
{
  int index;

  for (index = model->out_next; index < model->tail; index++) {
    chain_entry *entry = entry_at(model, index);
    if (entry->stage == STAGE_READY && model->now < entry->stop && output_allowed(model, entry))
      return 1;
  }
  return 0;
}

static int live_llr_held(crz_read_model *model)
{
  int slot;

  for (slot = 0; slot < model->llr_slots; slot++)
    if (model->llr_owner[slot] != 0 && model->llr_owner[slot] != model->redecode)
      return 1;
  return model->in_gate;
}

static void redecode_step(crz_read_model *model)
{
  chain_entry *entry = model->redecode;
  chain_entry *done;
  int slot;

  if (!model->redecode_running)
    return;

  /* start, or restart, between live sectors */
  if (entry->stage == STAGE_LIVE && entry->llr_slot < 0) {
    if (live_llr_held(model) || model->replay_entry != 0)
      return;
    for (slot = 0; slot < model->llr_slots; slot++)
      if (model->llr_owner[slot] == 0)
        break;
    model->llr_owner[slot] = entry;
    entry->llr_slot = slot;
    entry->pass = 1;
    memset(entry->ext, 0, CRZ_LDPC_N);
    start_replay(model, entry);
    return;
  }

  /* replay with zero a-priori input, then the erase pass */
  if (entry->stage == STAGE_REPLAY && model->now >= model->replay_end) {
    model->replay_entry = 0;
    entry->stage = STAGE_LIVE;
    entry->ready = erase_pass(model, model->now, &entry->sector.ranges);
  }
  if (entry->stage == STAGE_LIVE && entry->llr_slot >= 0 && model->now >= entry->ready)
    entry->stage = STAGE_READY;

  /* one decoder pass when no live job is ready */
  if (entry->stage == STAGE_READY && model->jobs < 2 && !live_ready(model) && free_output_slot(model) >= 0) {
    entry->write_ext = 0;
    start_job(model, entry);
  }

  /* finished: the descriptor joins the queue */
  if (entry->stage == STAGE_FINAL && model->tail - model->head < CHAIN_QUEUE &&
      desc_queued(model) < DESC_ENTRIES) {
    done = entry_at(model, model->tail);
    *done = *entry;
    done->sector.redecode = 1;
    done->sector.retained = 1;
    done->sector.global_iters = 1;
    done->sector.result = done->sector.syndrome_ok ? CRZ_RESULT_GOOD : CRZ_RESULT_UNCORRECTABLE;
    if (entry->out_slot >= 0)
      model->out_busy[entry->out_slot] = 1;
    entry->out_slot = -1;
    model->tail++;
    model->redecode_running = 0;
  }
}

int crz_read_model_redecode(crz_read_model *model, int seq, int allowed, int retry, const crz_read_zone *zone)
{
  chain_entry *entry = model->redecode;

  if (!allowed || !model->retained || model->redecode_running || (seq & 0xFFFF) != model->retained_seq)
    return 0;
  *entry = *model->kept;
  entry->zone = *zone;
  entry->retry = retry;
  entry->stage = STAGE_LIVE;
  entry->pass = 1;
  entry->stop = CHAIN_NEVER;
  entry->deadline = CHAIN_NEVER;
  entry->llr_slot = -1;
  entry->ap_slot = -1;
  entry->out_slot = -1;
  entry->sector.final = 0;
  entry->sector.stopped = 0;
  entry->sector.retained = 1;
  model->redecode_running = 1;
  return 1;
}

int crz_read_model_retain_status(const crz_read_model *model)
{
  return (model->retained ? 1 : 0) | (model->redecode_running ? 2 : 0) | ((model->retained_seq & 0xFFFF) << 16);
}

/* Sector framing and slot grant when a gate's decisions end */

static void close_gate(crz_read_model *model)
{
  const crz_read_zone *zone = &model->zone[model->gate_bank & 1];
  const chain_timing *timing = &model->timing;
  chain_entry *entry;
  crz_read_sector *sector;
  crz_fmt_result format;
  int grant;
  int slot;
  int r;

  if (model->tail - (model->out_next < model->head ? model->out_next : model->head) >= CHAIN_QUEUE)
    return;

  /* drop a record that finds the descriptor queue full, and its sector with it */
  if (desc_queued(model) >= DESC_ENTRIES) {
    crz_model_format_sector(model->x, model->erase, model->restart, model->count, &zone->fmt,
                            model->gate_retry, &format);
    if (format.has_data) {
      slot = model->redecode->llr_slot;
      cancel_redecode(model);
      if (slot >= 0)
        model->llr_free_clock[slot] = INT_MIN;
    }
    model->seq++;
    model->status_lost++;
    return;
  }

  entry = entry_at(model, model->tail);
  memset(entry, 0, sizeof(*entry));
  entry->llr_slot = -1;
  entry->ap_slot = -1;
  entry->out_slot = -1;
  entry->zone = *zone;
  entry->retry = model->gate_retry;
  sector = &entry->sector;
  sector->seq = model->seq & 0xFFFF;
  sector->zone = zone->zone;
  sector->bits = model->count;
  model->seq++;
  model->tail++;

  /* framing */
  crz_model_format_sector(model->x, model->erase, model->restart, model->count, &zone->fmt,
                            model->gate_retry, &format);
  sector->frame_start = format.frame_start;
  sector->sync_a = format.sync_a;
  sector->sync_b = format.sync_b;
  sector->result = format.result;
  entry->stage = STAGE_FINAL;
  sector->final = 1;
  sector->final_clock = model->now;
  if (!format.has_data)
    return;

  /* slots as they stood at the grant; a grant cancels a re-decode that holds a slot */
  grant = model->gate_clock + format.frame_start / model->lanes + 2;
  sector->grant = grant;
  chain_trace(model, "grant seq %d at %d", sector->seq, grant);
  slot = model->redecode->llr_slot;
  cancel_redecode(model);
  if (slot >= 0)
    model->llr_free_clock[slot] = INT_MIN;
  for (slot = 0; slot < model->llr_slots; slot++)
    if (model->llr_owner[slot] == 0 && model->llr_free_clock[slot] <= grant)
      break;
  if (slot == model->llr_slots) {
    sector->result = CRZ_RESULT_OVERRUN;
    return;
  }
  model->llr_owner[slot] = entry;
  entry->llr_slot = slot;

  /* frame, erasure pointers and the live pass */
  sector->erased_bits = format.erased_bits;
  sector->ranges.count = format.range_count;
  for (r = 0; r < format.range_count; r++) {
    sector->ranges.first[r] = format.range_first[r];
    sector->ranges.last[r] = format.range_last[r];
  }
  memcpy(sector->frame_y, model->y + format.frame_start, CRZ_FRAME_BITS);
  memcpy(sector->frame_erase, model->erase + format.frame_start, CRZ_FRAME_BITS);
  crz_model_detect_pass(sector->frame_y, sector->frame_erase, 0, zone, &sector->ranges, entry->channel);
  sector->has_data = 1;
  sector->final = 0;
  sector->result = CRZ_RESULT_GOOD;

  /* the same first pass without the pointers, for comparison */
  sector->plain_iters = -1;
  if (format.range_count > 0) {
    crz_read_sector plain;
    crz_model_decode_frame(sector->frame_y, sector->frame_erase, zone, 0, entry->retry, 1, -1, &plain);
    sector->plain_iters = plain.local_iters;
    sector->plain_ok = plain.syndrome_ok;
  }

  /* provisional first pass without the schedule */
  {
    uint8_t *decision = (uint8_t *)malloc(CRZ_LDPC_N);
    crz_ldpc_result result;
    crz_model_ldpc_decode_layers(entry->channel, cap_of(zone, entry->retry, 1), -1, decision, 0, &result);
    take_result(sector, &result, decision);
    sector->global_iters = 1;
    sector->first_iters = result.iterations;
    free(decision);
  }

  entry->pass = 1;
  entry->stage = STAGE_LIVE;
  entry->ready = erase_pass(model, grant + timing->frame_delay + timing->frame_clocks + timing->live_latency,
                            &sector->ranges);
  entry->deadline = grant + timing->deadline;
  entry->stop = entry->deadline - timing->stop_margin;
}

static void clear_schedule(crz_read_model *model, int abort_result)
{
  int index;
  int s;

  for (index = model->head; index < model->tail; index++) {
    chain_entry *entry = entry_at(model, index);
    if (entry->stage == STAGE_FINAL)
      continue;
    if (abort_result < 0) {
      model->tail = index;
      break;
    }
    entry->stage = STAGE_FINAL;
    entry->sector.final = 1;
    entry->sector.has_data = 0;
    entry->sector.global_iters = 0;
    entry->sector.local_iters = 0;
    entry->sector.corrected_bits = 0;
    entry->sector.erased_bits = 0;
    entry->sector.result = abort_result;
  }
  for (s = 0; s < CHAIN_LLR_SLOTS; s++) {
    model->llr_owner[s] = 0;
    model->llr_free_clock[s] = INT_MIN;
  }
  memset(model->ap_busy, 0, sizeof(model->ap_busy));
  memset(model->erase_end, 0, sizeof(model->erase_end));
  memset(model->out_busy, 0, sizeof(model->out_busy));
  model->replay_entry = 0;
  model->jobs = 0;
  model->redecode_running = 0;
  model->retained = 0;
  if (model->out_next > model->tail)
    model->out_next = model->tail;
  model->out_busy_sector = 0;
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
  in.next_bank = (uint8_t)model->next_bank;
  in.next_retry = (uint8_t)model->next_retry;
  for (i = 0; i < model->lanes; i++)
    in.adc[i] = adc[i];
  model->cfg.chan_rst = (uint8_t)chan_rst;
  crz_live_step(model->live, &model->cfg, &in, out);
  model->loops[0] = out->gain_code;
  model->loops[1] = out->phase_code;
  model->loops[2] = out->freq;
  model->now++;

  /* resets */
  if (!rst_n) {
    model->seq = 0;
    model->status_lost = 0;
    clear_schedule(model, -1);
    model->out_next = model->tail;
  } else if (chan_rst) {
    clear_schedule(model, CRZ_RESULT_ABORTED);
  }
  if (!rst_n || chan_rst) {
    model->in_gate = 0;
    return;
  }

  /* collect the decision stream of each gate */
  if (out->dec.valid) {
    if (out->dec.tag.start || !model->in_gate) {
      model->in_gate = 1;
      model->count = 0;
      model->gate_bank = out->dec.tag.bank;
      model->gate_retry = out->dec.tag.retry;
      model->gate_clock = model->now;
    }
    for (i = 0; i < model->lanes && model->count < CRZ_FORMAT_MAX_BITS; i++) {
      model->x[model->count] = out->dec.x[i];
      model->erase[model->count] = out->dec.erase[i];
      model->restart[model->count] = (uint8_t)(i == 0 && out->dec.restart);
      model->y[model->count] = (int8_t)out->dec.data[i];
      model->count++;
    }
  } else if (model->in_gate) {
    model->in_gate = 0;
    close_gate(model);
  }

  schedule_step(model);
  redecode_step(model);
  output_step(model);
}

int crz_read_model_status_lost(const crz_read_model *model)
{
  return model->status_lost;
}

int crz_read_model_pending(const crz_read_model *model)
{
  int index;

  for (index = model->head; index < model->tail; index++)
    if (!model->queue[index % CHAIN_QUEUE].sector.final)
      break;
  return index - model->head;
}

const crz_read_sector *crz_read_model_peek(const crz_read_model *model)
{
  if (model->tail == model->head)
    return 0;
  return &model->queue[model->head % CHAIN_QUEUE].sector;
}

void crz_read_model_pop(crz_read_model *model)
{
  chain_entry *entry;

  if (model->tail == model->head)
    return;
  entry = &model->queue[model->head % CHAIN_QUEUE];
  model->last_valid = entry->sector.has_data;
  if (entry->sector.has_data) {
    memcpy(model->last_channel, entry->decoded, CRZ_LDPC_N);
    model->last_cap = entry->cap;
    model->last_layers = entry->layers;
  }
  model->head++;
}

int crz_read_model_rerun(const crz_read_model *model, int layers, crz_ldpc_result *result, uint8_t *decision)
{
  if (!model->last_valid)
    return 0;
  crz_model_ldpc_decode_layers(model->last_channel, model->last_cap, layers < 0 ? model->last_layers : layers,
                               decision, 0, result);
  return 1;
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

int crz_read_set_next(int h, int bank, int retry)
{
  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  crz_read_model_set_next(chain_handles[h], bank, retry);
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

void crz_read_hold(int h, int gain_freeze, int timing_freeze)
{
  if (h >= 0 && h < CHAIN_HANDLES && chain_handles[h] != 0) {
    chain_handles[h]->cfg.gain_freeze = (uint8_t)(gain_freeze != 0);
    chain_handles[h]->cfg.timing_freeze = (uint8_t)(timing_freeze != 0);
  }
}

void crz_read_port(int h, int tready)
{
  if (h >= 0 && h < CHAIN_HANDLES && chain_handles[h] != 0)
    crz_read_model_port(chain_handles[h], tready);
}

int crz_read_redecode(int h, int seq, int allowed, int retry, const uint32_t words[CRZ_ZONE_WORDS], int zone)
{
  crz_read_zone image;

  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  crz_model_zone_unpack(words, zone, &image);
  return crz_read_model_redecode(chain_handles[h], seq, allowed, retry, &image);
}

int crz_read_status_lost(int h)
{
  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  return crz_read_model_status_lost(chain_handles[h]);
}

int crz_read_retain_status(int h)
{
  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  return crz_read_model_retain_status(chain_handles[h]);
}

int crz_read_next(int h, uint32_t status[2], uint32_t words[CRZ_SECTOR_WORDS], int32_t info[16])
{
  const crz_read_sector *sector;
  uint64_t value;
  int crc_ok = 0;
  int result;

  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  if (crz_read_model_pending(chain_handles[h]) == 0)
    return 0;
  sector = crz_read_model_peek(chain_handles[h]);

  memset(words, 0, sizeof(uint32_t) * CRZ_SECTOR_WORDS);
  if (sector->has_data)
    crc_ok = crz_model_sector_words(sector->codeword, words);

  /* status word in the crz_status_t layout */
  result = sector->has_data && !(sector->syndrome_ok && crc_ok) ? CRZ_RESULT_UNCORRECTABLE : sector->result;
  value = (uint64_t)(sector->seq & 0xFFFF);
  value |= (uint64_t)(sector->zone & 15) << 16;
  value |= (uint64_t)result << 21;
  value |= (uint64_t)(sector->retained & 1) << 25;
  if (sector->has_data) {
    value |= (uint64_t)(sector->global_iters & 3) << 26;
    value |= (uint64_t)(sector->local_iters > 63 ? 63 : sector->local_iters) << 28;
    value |= (uint64_t)(sector->erased_bits & 0x3FFF) << 34;
    value |= (uint64_t)(sector->corrected_bits & 0xFFFF) << 48;
  }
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
  info[8] = sector->stopped;
  info[9] = sector->redecode;
  info[10] = sector->plain_iters;
  info[11] = sector->plain_ok;
  info[12] = sector->grant;
  info[13] = sector->final_clock;
  info[14] = sector->second_budget;
  info[15] = sector->ranges.count;
  crz_read_model_pop(chain_handles[h]);
  return 1;
}

int crz_read_rerun(int h, int layers, int32_t info[4], uint32_t words[CRZ_SECTOR_WORDS])
{
  crz_ldpc_result result;
  uint8_t *decision;
  int ok;

  if (h < 0 || h >= CHAIN_HANDLES || chain_handles[h] == 0)
    return -1;
  decision = (uint8_t *)malloc(CRZ_LDPC_N);
  ok = crz_read_model_rerun(chain_handles[h], layers, &result, decision);
  if (ok) {
    info[0] = result.iterations;
    info[1] = result.syndrome_ok;
    info[2] = result.corrected_bits > 65535 ? 65535 : result.corrected_bits;
    info[3] = result.layers;
    crz_model_sector_words(decision, words);
  }
  free(decision);
  return ok;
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
  for (j = 0; j < CRZ_EQ_TAPS; j++) {
    image->live.eq_taps[j] = (int16_t)signed_field(words[2 + j], 0, 10);
    image->live.eq_amp[j] = (int8_t)signed_field(words[2 + j], 16, 8);
  }
  image->live.lms_shift = (uint8_t)field(words[12], 0, 4);
  image->live.held_tap = (uint8_t)field(words[12], 4, 4);
  for (j = 0; j < CRZ_TARGET_TAPS; j++) {
    image->live.target[j] = (int8_t)signed_field(words[13], 4 * j, 4);
    image->sd.g[j] = image->live.target[j];
  }
  image->live.gain_default = (uint8_t)field(words[14], 0, 8);
  image->live.freq_default = signed_field(words[15], 0, 20);
  image->live.gain_acq_shift = (uint8_t)field(words[14], 8, 4);
  image->live.gain_trk_shift = (uint8_t)field(words[14], 12, 4);
  image->live.gain_acq_level = (uint16_t)field(words[14], 16, 13);
  image->live.gain_acq_ripple = (uint8_t)field(words[14], 29, 3);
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

#define ZONE_CURSOR_TAP 4
#define ZONE_AMP_PEAK 64.0
#define ZONE_LOADED_GAIN 177
#define ZONE_LOADED_CODES 28.0
#define ZONE_POSITION 64
#define ZONE_TRACK_BITS (ZONE_POSITION + CRZ_SECTOR_BITS + 64)
#define ZONE_FIT_FIRST 400
#define ZONE_FIT_BITS 8192
#define ZONE_LEVEL_PHASES 4
#define ZONE_LEVEL_WINDOWS 25

/* Narrow Lorentzian */
#define NARROW_USER_DENSITY (2.0 * 32768.0 / 38690.0)
#define NARROW_ADC_SCALE 27.1
#define NARROW_NOISE_CODES 1.2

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
  words[12] = 0x00000048u;
  words[13] = 0x00000121u;
  words[14] = 0x4EEE8480u;
  words[16] = 0x00006161u;
  for (p = 0; p < CRZ_SD_PATTERNS; p++)
    words[17 + p] = 0x00400000u;
  words[25] = 0x00000004u;
  words[26] = 0x00201804u;
  words[27] = 0x00001008u;
  words[28] = 0x080C0404u;
}

/* Write the taps, the held tap and the target of a zone, and return the held tap (the largest) */
static int put_taps(const int taps[CRZ_EQ_TAPS], const int target[CRZ_TARGET_TAPS],
                    uint32_t words[CRZ_ZONE_WORDS])
{
  int largest = 0;
  int cursor = 0;
  int i;

  for (i = 0; i < CRZ_EQ_TAPS; i++) {
    words[2 + i] = put_field(words[2 + i], taps[i], 0, 10);
    if (abs(taps[i]) > largest) {
      largest = abs(taps[i]);
      cursor = i;
    }
  }
  words[12] = put_field(words[12], cursor, 4, 4);
  for (i = 0; i < CRZ_TARGET_TAPS; i++)
    words[13] = put_field(words[13], target[i], 4 * i, 4);
  return cursor;
}

/*
 * Factory taps for an AFE gain, with the main cursor on t4. With adapted clear they are the
 * least-squares design, and with adapted set they are the taps that the floating-point LMS
 * reaches with its main tap held under its zero-forcing AGC, the AGC gain folded in. Returns the
 * design's delay, or -1 when the design fails or puts its largest tap elsewhere.
 */
static int design_taps(double user_density, double snr_db, const int target[CRZ_TARGET_TAPS], int seed,
                       double gain, int adapted, uint32_t words[CRZ_ZONE_WORDS])
{
  crz_float_cfg cfg;
  crz_float_result result;
  double scale;
  double amp[CRZ_EQ_TAPS];
  double amp_peak = 0.0;
  int taps[CRZ_EQ_TAPS] = {0};
  int cursor;
  int i;

  crz_float_default(&cfg);
  cfg.channel.user_density = user_density;
  cfg.channel.snr_db = snr_db;
  cfg.eq_taps = CRZ_EQ_TAPS;
  cfg.train_bits = 20000;
  cfg.bits = 1000;
  cfg.seed = (uint64_t)seed;
  cfg.adaptive = adapted;
  for (i = 0; i < CRZ_TARGET_TAPS; i++)
    cfg.target[i] = target != 0 ? target[i] : 0;
  if (crz_float_run(&cfg, &result) != 0)
    return -1;

  /* tap j multiplies f(m + 3 - j), with f = 4 x ADC and ADC = adc_scale x gain x readback */
  scale = 16.0 * 128.0 / (4.0 * cfg.channel.adc_scale * gain);
  if (adapted)
    scale *= result.gain;
  for (i = 0; i < CRZ_EQ_TAPS; i++) {
    int j = i + 3 - result.eq_delay;
    double tap = scale * result.eq[i];

    if (j >= 0 && j < CRZ_EQ_TAPS)
      taps[j] = crz_model_clamp((int)(tap < 0 ? tap - 0.5 : tap + 0.5), -512, 511);
  }
  cursor = put_taps(taps, result.target, words);

  /* amplitude vector of every tap with its largest magnitude at 64, and the main cursor as the held tap */
  for (i = 0; i < CRZ_EQ_TAPS; i++)
    amp[i] = result.eq_amp[i + result.eq_delay - 3 + 8];
  for (i = 0; i < CRZ_EQ_TAPS; i++)
    if (fabs(amp[i]) > amp_peak)
      amp_peak = fabs(amp[i]);
  for (i = 0; i < CRZ_EQ_TAPS && amp_peak > 0.0; i++)
    words[2 + i] = put_field(words[2 + i], (int)lround(ZONE_AMP_PEAK * amp[i] / amp_peak), 16, 8);
  return cursor == ZONE_CURSOR_TAP ? result.eq_delay : -1;
}

/*
 * Level ripple and acquisition level of a zone at a gain code, on the noise-free channel. The 25
 * windows of eight groups start at preamble bits 32, 36, ..., 128, and each is read at the nine
 * sampling offsets k/9 T from the bit centres (k = -4 to 4). The ripple is the cosine term of the
 * exact level against the exact window phase, in whole codes. The level is the mean of L(M) with
 * that ripple taken out, from samples quantized by the ADC and taken through the acquisition tap.
 */
static void preamble_level(const crz_chan *chan, int code, double adc_scale, int *ripple, int *level)
{
  double gain = pow(10.0, (code - CRZ_CHAN_GAIN_NOMINAL) / 200.0) * adc_scale;
  double exact[2 * ZONE_LEVEL_PHASES + 1][ZONE_LEVEL_WINDOWS];
  double angle[2 * ZONE_LEVEL_PHASES + 1][ZONE_LEVEL_WINDOWS];
  long sums[2 * ZONE_LEVEL_PHASES + 1][ZONE_LEVEL_WINDOWS][2];
  double exact_mean = 0.0;
  double cosine = 0.0;
  double level_sum = 0.0;
  int levels = 0;
  int phase;
  int n;

  /* sums of every window, exact and as the tap reads them */
  for (phase = 0; phase <= 2 * ZONE_LEVEL_PHASES; phase++) {
    double offset = (phase - ZONE_LEVEL_PHASES) / (2.0 * ZONE_LEVEL_PHASES + 1.0);

    for (n = 0; n < ZONE_LEVEL_WINDOWS; n++) {
      int first = 32 + 4 * n;
      double exact_i = 0.0;
      double exact_q = 0.0;
      long sum_i = 0;
      long sum_q = 0;
      double v[4];
      int w[4];
      int k;
      int i;

      for (k = 0; k < 32; k += 4) {
        for (i = 0; i < 4; i++) {
          v[i] = gain * crz_chan_analog_ptr(chan, ZONE_POSITION + first + k + i + 0.5 + offset);
          w[i] = crz_loops_tap(crz_chan_quantize(v[i]));
        }
        exact_i += v[0] - v[2];
        exact_q += v[3] - v[1];
        sum_i += w[0] - w[2];
        sum_q += w[3] - w[1];
      }
      exact[phase][n] = 1600.0 * log10(hypot(exact_i, exact_q));
      /* four times the angle of the sum vector is the window phase plus half a bit */
      angle[phase][n] = 4.0 * atan2(exact_q, exact_i);
      exact_mean += exact[phase][n];
      sums[phase][n][0] = sum_i;
      sums[phase][n][1] = sum_q;
      levels++;
    }
  }

  /* cosine term of the exact level against the window phase */
  exact_mean /= levels;
  for (phase = 0; phase <= 2 * ZONE_LEVEL_PHASES; phase++)
    for (n = 0; n < ZONE_LEVEL_WINDOWS; n++)
      cosine -= 2.0 * (exact[phase][n] - exact_mean) * cos(angle[phase][n]) / levels;
  *ripple = crz_model_clamp((int)lround(-cosine / 8.0), 0, 7);

  for (phase = 0; phase <= 2 * ZONE_LEVEL_PHASES; phase++)
    for (n = 0; n < ZONE_LEVEL_WINDOWS; n++) {
      int32_t tau;
      int32_t window_level;

      crz_loops_estimate(sums[phase][n][0], sums[phase][n][1], &tau, &window_level);
      level_sum += window_level + crz_loops_ripple(*ripple, tau);
    }
  *level = (int)lround(level_sum / levels);
}

/*
 * Gain default and acquisition level of a zone from its taps and target, on the noise-free
 * channel of the design with a sector of random data. The default is the code at which the
 * gain error e_g of the data field averages zero, and the level is the mean L(M) of full
 * preamble windows read at that code over the sampling phases.
 */
static void design_gain(double user_density, double adc_scale, int seed, uint32_t words[CRZ_ZONE_WORDS])
{
  static uint8_t nrz[CRZ_SECTOR_BITS];
  static uint8_t precomp[CRZ_SECTOR_BITS];
  static uint32_t data[CRZ_SECTOR_WORDS];
  static const uint8_t table[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  crz_float_cfg float_cfg;
  crz_chan *chan;
  crz_rng rng;
  double readback[ZONE_FIT_BITS + 16];
  double best = 0.0;
  double best_square = 1.0;
  double gain;
  int taps[CRZ_EQ_TAPS];
  int g[CRZ_TARGET_TAPS];
  int level;
  int ripple;
  int code;
  int delay;
  int i;
  int m;

  for (i = 0; i < CRZ_EQ_TAPS; i++)
    taps[i] = signed_field(words[2 + i], 0, 10);
  for (i = 0; i < CRZ_TARGET_TAPS; i++)
    g[i] = signed_field(words[13], 4 * i, 4);

  /* write one sector on the design's channel with the noise off */
  crz_float_default(&float_cfg);
  float_cfg.channel.user_density = user_density;
  float_cfg.channel.snr_db = CRZ_CHAN_SNR_OFF;
  float_cfg.channel.adc_scale = adc_scale;
  chan = crz_chan_new(&float_cfg.channel, ZONE_TRACK_BITS, 8, (uint64_t)(uint32_t)seed + 29u);
  crz_rng_seed(&rng, (uint64_t)(uint32_t)seed * 7919u + 3u);
  for (i = 0; i < CRZ_SECTOR_WORDS; i++)
    data[i] = (uint32_t)(crz_rng_next(&rng) >> 32);
  crz_model_write_sector(data, table, 0, nrz, precomp);
  crz_chan_write_ptr(chan, ZONE_POSITION, CRZ_SECTOR_BITS, nrz, NULL);

  /* equalizer output at code 128 against the target levels, at the delay that matches best */
  for (i = 0; i < ZONE_FIT_BITS + 16; i++)
    readback[i] = float_cfg.channel.adc_scale *
                  crz_chan_analog_ptr(chan, ZONE_POSITION + ZONE_FIT_FIRST - 8 + i + 0.5);
  for (delay = -4; delay <= 8; delay++) {
    double product = 0.0;
    double square = 0.0;

    for (m = 8; m < ZONE_FIT_BITS + 8; m++) {
      int bit = ZONE_FIT_FIRST - 8 + m - delay;
      double y = 0.0;
      double level = 0.0;
      int j;

      for (j = 0; j < CRZ_EQ_TAPS; j++)
        if (m + 3 - j >= 0 && m + 3 - j < ZONE_FIT_BITS + 16)
          y += taps[j] * 4.0 * readback[m + 3 - j] / 128.0;
      for (j = 0; j < CRZ_TARGET_TAPS; j++)
        level += g[j] * (2.0 * nrz[bit - j] - 1.0);
      product += y * level;
      square += level * level;
    }
    if (product > best) {
      best = product;
      best_square = square;
    }
  }
  gain = best > 0.0 ? 16.0 * best_square / best : 1.0;
  code = crz_model_clamp((int)lround(CRZ_CHAN_GAIN_NOMINAL + 200.0 * log10(gain)), 0, 255);

  preamble_level(chan, code, float_cfg.channel.adc_scale, &ripple, &level);
  crz_chan_free(chan);

  words[14] = put_field(words[14], code, 0, 8);
  words[14] = put_field(words[14], level, 16, 13);
  words[14] = put_field(words[14], ripple, 29, 3);
}

int crz_model_design_zone(double user_density, double snr_db, const int target[CRZ_TARGET_TAPS], int seed,
                          uint32_t words[CRZ_ZONE_WORDS])
{
  int delay;

  crz_model_zone_defaults(words);
  delay = design_taps(user_density, snr_db, target, seed, 1.0, 0, words);
  if (delay >= 0)
    design_gain(user_density, CRZ_CHAN_ADC_SCALE, seed, words);
  return delay;
}

/* Zone for the ideal PR4 channel */
int crz_model_design_zone_pr4(double adc_scale, int seed, uint32_t words[CRZ_ZONE_WORDS])
{
  static uint8_t nrz[CRZ_SECTOR_BITS];
  static uint8_t precomp[CRZ_SECTOR_BITS];
  static uint32_t data[CRZ_SECTOR_WORDS];
  static const uint8_t table[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static const int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  crz_chan_param channel;
  crz_chan *chan;
  int delay;
  int ripple;
  int level;
  int i;

  delay = crz_model_design_zone(CRZ_CHAN_DU_REF, 23.0, target, seed, words);
  if (delay < 0)
    return delay;
  for (i = 0; i < CRZ_EQ_TAPS; i++)
    words[2 + i] = i == 3 ? put_field(put_field(0, 256, 0, 10), (int)ZONE_AMP_PEAK, 16, 8) : 0;
  words[12] = put_field(words[12], 3, 4, 4);
  words[14] = put_field(words[14], CRZ_CHAN_GAIN_NOMINAL, 0, 8);

  /* write a sector on the noise-free PR4 channel and read its preamble level */
  crz_chan_default(&channel);
  channel.shape = CRZ_SHAPE_PR4;
  channel.adc_scale = adc_scale;
  chan = crz_chan_new(&channel, ZONE_TRACK_BITS, 8, (uint64_t)(uint32_t)seed + 29u);
  if (chan == NULL)
    return -1;
  for (i = 0; i < CRZ_SECTOR_WORDS; i++)
    data[i] = (uint32_t)i * 2654435761u;
  crz_model_write_sector(data, table, 0, nrz, precomp);
  crz_chan_write_ptr(chan, ZONE_POSITION, CRZ_SECTOR_BITS, nrz, NULL);
  preamble_level(chan, CRZ_CHAN_GAIN_NOMINAL, adc_scale, &ripple, &level);
  words[14] = put_field(words[14], level, 16, 13);
  words[14] = put_field(words[14], ripple, 29, 3);
  crz_chan_free(chan);
  return 0;
}

int crz_model_design_zone_loaded(double user_density, double snr_db, const int target[CRZ_TARGET_TAPS], int seed,
                                 uint32_t words[CRZ_ZONE_WORDS])
{
  double gain = pow(10.0, (ZONE_LOADED_GAIN - CRZ_CHAN_GAIN_NOMINAL) * 0.1 / 20.0);
  double factor = ZONE_LOADED_CODES / CRZ_CHAN_ADC_SCALE;
  int delay;
  int ta;
  int dropout;

  crz_model_zone_defaults(words);

  /* amplitude thresholds for the loading */
  ta = (int)lround(field(words[0], 16, 8) * factor);
  dropout = (int)lround(field(words[0], 24, 8) * factor);
  words[0] = put_field(words[0], crz_model_clamp(ta, 0, 255), 16, 8);
  words[0] = put_field(words[0], crz_model_clamp(dropout, 0, 255), 24, 8);

  /* metrics at weight 64 in place of 255 keep the LLR scale with a shift 2 lower */
  words[25] = put_field(words[25], field(words[25], 0, 4) - 2, 0, 4);

  /*
   * Take the adapted taps, not the least-squares ones. The LMS keeps t4, t5 - t3 and the
   * amplitude along the target at their factory values, so least-squares taps would carry
   * their shrunk pulse and its residual interference through every sector.
   */
  delay = design_taps(user_density, snr_db, target, seed, gain, 1, words);
  if (delay >= 0)
    design_gain(user_density, CRZ_CHAN_ADC_SCALE, seed, words);
  return delay;
}

/* Narrow Lorentzian channel and its zone */
int crz_model_narrow_channel(int chan, int seed, uint32_t words[CRZ_ZONE_WORDS], double *adc_scale)
{
  static const int taps[CRZ_EQ_TAPS] = {-2, -1, -3, -79, 255, -79, -3, -1, -2, 0};
  static const int target[CRZ_TARGET_TAPS] = {3, 0, -3};
  int cursor;

  /* zone with fixed taps and the gain values that follow from them */
  crz_model_zone_defaults(words);
  cursor = put_taps(taps, target, words);
  design_gain(NARROW_USER_DENSITY, NARROW_ADC_SCALE, seed, words);

  /* put the channel in place */
  *adc_scale = NARROW_ADC_SCALE;
  if (crz_chan_set(chan, "user_density", NARROW_USER_DENSITY) != 0 ||
      crz_chan_set(chan, "shape", CRZ_SHAPE_LORENTZIAN) != 0 ||
      crz_chan_set(chan, "adc_scale", NARROW_ADC_SCALE) != 0 ||
      crz_chan_set(chan, "noise_rms", NARROW_NOISE_CODES / NARROW_ADC_SCALE) != 0)
    return -1;
  return cursor == ZONE_CURSOR_TAP ? 0 : -1;
}
