-f rtl/crz_pkgif.f
rtl/loops/crz_loop_fit_pkg.sv
rtl/loops/crz_loop_acq_pkg.sv
rtl/loops/crz_loop_acq_gain.sv
syn/wrappers/crz_loop_acq_gain_syn.sv
