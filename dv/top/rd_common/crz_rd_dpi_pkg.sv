// Read model imports

package crz_rd_dpi_pkg;

  // Read channel model, one handle per build
  import "DPI-C" function int crz_read_open(input int lanes);
  import "DPI-C" function void crz_read_close(input int h);
  import "DPI-C" function int crz_read_set_zone(
    input int h,
    input int bank,
    input int unsigned words[64],
    input int zone
  );
  import "DPI-C" function int crz_read_set_next(
    input int h,
    input int bank,
    input int retry
  );
  import "DPI-C" function int crz_read_clock(
    input int h,
    input int rst_n,
    input int chan_rst,
    input int valid,
    input int start,
    input int bank,
    input int retry,
    input byte adc[8]
  );
  import "DPI-C" function void crz_read_port(
    input int h,
    input int tready
  );
  import "DPI-C" function void crz_read_hold(
    input int h,
    input int gain_freeze,
    input int timing_freeze
  );
  import "DPI-C" function int crz_read_redecode(
    input int h,
    input int seq,
    input int allowed,
    input int retry,
    input int unsigned words[64],
    input int zone
  );
  import "DPI-C" function int crz_read_retain_status(input int h);
  import "DPI-C" function int crz_read_status_lost(input int h);
  import "DPI-C" function int crz_read_next(
    input int h,
    output int unsigned status[2],
    output int unsigned words[1024],
    output int info[16]
  );
  import "DPI-C" function int crz_read_rerun(
    input int h,
    input int layers,
    output int info[4],
    output int unsigned words[1024]
  );
  import "DPI-C" function int crz_read_loops(
    input int h,
    output int state[3]
  );

  // Modulation encoder, for payloads with chosen code bits
  import "DPI-C" function int unsigned crz_wr_mod_encode(input int unsigned user_word);

  // Live path model, clock by clock
  import "DPI-C" function int crz_live_open(input int lanes);
  import "DPI-C" function int crz_live_set_bank(
    input int h,
    input int bank,
    input int image[33]
  );
  import "DPI-C" function int crz_live_set_adapt(
    input int h,
    input int eq_adapt
  );
  import "DPI-C" function int crz_live_clock(
    input int h,
    input int rst_n,
    input int chan_rst,
    input int dc_freeze,
    input int valid,
    input int tag[4],
    input byte adc[8],
    input byte unsigned erase[8],
    output int result[104]
  );

  // Zone images
  import "DPI-C" function void crz_model_zone_defaults(output int unsigned words[64]);
  import "DPI-C" function int crz_model_design_zone(
    input real user_density,
    input real snr_db,
    input int target[3],
    input int seed,
    output int unsigned words[64]
  );
  import "DPI-C" function int crz_model_design_zone_pr4(
    input real adc_scale,
    input int seed,
    output int unsigned words[64]
  );
  import "DPI-C" function int crz_model_design_zone_loaded(
    input real user_density,
    input real snr_db,
    input int target[3],
    input int seed,
    output int unsigned words[64]
  );
  import "DPI-C" function int crz_model_narrow_channel(
    input int chan,
    input int seed,
    output int unsigned words[64],
    output real adc_scale
  );

endpackage
