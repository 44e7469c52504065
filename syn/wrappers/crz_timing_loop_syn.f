-f rtl/crz_pkgif.f
rtl/loops/crz_loop_fit_pkg.sv
rtl/loops/crz_acq_est_if.sv
rtl/loops/crz_loop_err_if.sv
rtl/loops/crz_timing_loop.sv
syn/wrappers/crz_timing_loop_syn.sv
