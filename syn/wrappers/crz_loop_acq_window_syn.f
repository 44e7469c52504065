-f rtl/crz_pkgif.f
rtl/loops/crz_loop_acq_pkg.sv
rtl/loops/crz_loop_acq_window.sv
syn/wrappers/crz_loop_acq_window_syn.sv
