// Reference model imports

package crz_tb_dpi_pkg;

  // Channel handle and parameters
  import "DPI-C" function int crz_chan_open(
    input int track_bits,
    input int lanes,
    input int seed
  );
  import "DPI-C" function void crz_chan_close(input int h);
  import "DPI-C" function int crz_chan_set(
    input int h,
    input string name,
    input real value
  );
  import "DPI-C" function real crz_chan_pw50(input int h);

  // Medium
  import "DPI-C" function int crz_chan_write(
    input int h,
    input int position,
    input int count,
    input byte unsigned nrz[8],
    input byte unsigned precomp[8]
  );
  import "DPI-C" function int crz_chan_bit(
    input int h,
    input int position
  );
  import "DPI-C" function int crz_chan_add_defect(
    input int  h,
    input int  position,
    input int  length,
    input real depth
  );
  import "DPI-C" function int crz_chan_add_asperity(
    input int  h,
    input int  position,
    input real amplitude,
    input int  decay_bits
  );
  import "DPI-C" function void crz_chan_clear_events(input int h);

  // AFE
  import "DPI-C" function void crz_chan_read_begin(
    input int  h,
    input real position
  );
  import "DPI-C" function void crz_chan_clock(
    input int h,
    input int gain_code,
    input int phase_code,
    output byte adc[8]
  );
  import "DPI-C" function real crz_chan_analog(
    input int  h,
    input real position
  );
  import "DPI-C" function real crz_chan_noise(input int h);
  import "DPI-C" function void crz_chan_instants(
    input int h,
    output real instant[8]
  );
  import "DPI-C" function real crz_chan_next_instant(input int h);
  import "DPI-C" function real crz_chan_timing_error(input real instant);
  import "DPI-C" function int crz_chan_quantize(input real value);

  // Channel checks
  import "DPI-C" function int crz_chan_check_snr(input int seed);
  import "DPI-C" function int crz_chan_check_afe(input int seed);
  import "DPI-C" function int crz_chan_check_medium(input int seed);

  // Write path model, on open arrays of 1,024 words, 8 table entries and 39,098 bits
  import "DPI-C" crz_dpi_write_sector = function void crz_model_write_sector(
    input int unsigned words[],
    input byte unsigned precomp_table[],
    input int enable,
    output byte unsigned nrz[],
    output byte unsigned precomp[]);
  import "DPI-C" crz_dpi_stream_runs = function void crz_wr_stream_runs(
    input byte unsigned nrz[],
    output int k,
    output int mtr,
    output int i_run);
  import "DPI-C" function int crz_wr_check(input int seed);

  // Floating-point channel
  import "DPI-C" function real crz_float_ber(
    input real snr_db,
    input real user_density,
    input int  bits,
    input int  seed
  );
  import "DPI-C" function real crz_float_snr_for_ber(
    input real target_ber,
    input real user_density,
    input int  bits,
    input int  seed
  );
  import "DPI-C" function int crz_float_check(input int seed);

endpackage
