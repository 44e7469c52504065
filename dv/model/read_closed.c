/* Closed read of a written sector */

#include <string.h>

#include "crz_model.h"

int crz_closed_open(crz_closed_read *read, const crz_chan_param *param, int track_bits,
                    uint64_t seed, int position, const uint8_t *nrz, int lead, double tau0)
{
  long preamble_sample = (read->start + lead - 2) * read->lanes;
  crz_chan_param placed = *param;

  /* place the first preamble sample, lead clocks after the gate opens, at tau0 */
  placed.read_offset = tau0 - preamble_sample * param->ppm * 1e-6;
  read->chan = crz_chan_new(&placed, track_bits, read->lanes, seed);
  read->live = crz_live_new(read->lanes);
  read->samples = 0;
  memset(read->pipe, 0, sizeof(read->pipe));
  if (read->chan == NULL || read->live == NULL) {
    crz_closed_close(read);
    return -1;
  }
  crz_chan_write_ptr(read->chan, position, CRZ_SECTOR_BITS, nrz, NULL);
  crz_chan_read_begin_ptr(read->chan, position - preamble_sample);
  return 0;
}

void crz_closed_clock(crz_closed_read *read, const crz_live_cfg *cfg, long clock,
                      crz_live_output *out)
{
  crz_live_input in;
  int8_t adc[CRZ_MAX_LANES];
  long gate = clock - read->start;
  int i;

  /* clock the model on the adc of two AFE calls ago */
  memset(&in, 0, sizeof(in));
  in.rst_n = clock >= 3;
  in.valid = gate >= 0 && gate < read->valid_clocks;
  in.tag.start = gate == 0;
  for (i = 0; i < read->lanes; i++)
    in.adc[i] = in.valid ? read->pipe[0][i] : 0;
  crz_live_step(read->live, cfg, &in, out);

  /* sample with the codes of this clock, so a code visible in clock n reaches adc in n + 4 */
  crz_chan_clock_ptr(read->chan, out->gain_code, out->phase_code, NULL, adc);
  memcpy(read->pipe[0], read->pipe[1], sizeof(read->pipe[0]));
  memcpy(read->pipe[1], adc, sizeof(read->pipe[1]));
  if (gate + 2 >= 0 && (gate + 3) * read->lanes <= read->capacity) {
    for (i = 0; i < read->lanes; i++)
      read->instant[(gate + 2) * read->lanes + i] =
          crz_chan_instant_ptr(read->chan, crz_chan_samples_ptr(read->chan) - read->lanes + i);
    read->samples = (gate + 3) * read->lanes;
  }
}

void crz_closed_close(crz_closed_read *read)
{
  crz_chan_free(read->chan);
  crz_live_free(read->live);
}
