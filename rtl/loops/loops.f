rtl/loops/crz_loop_fit_pkg.sv
rtl/loops/crz_loop_acq_pkg.sv
rtl/loops/crz_acq_est_if.sv
rtl/loops/crz_loop_err_if.sv
rtl/loops/crz_loop_acq_window.sv
rtl/loops/crz_loop_acq_reference.sv
rtl/loops/crz_loop_acq_fit.sv
rtl/loops/crz_loop_acq_gain.sv
rtl/loops/crz_loop_acq_refit.sv
rtl/loops/crz_loop_acq.sv
rtl/loops/crz_loop_error.sv
rtl/loops/crz_gain_loop.sv
rtl/loops/crz_timing_loop.sv
rtl/loops/crz_loops_checker.sv
rtl/loops/crz_loop_error_checker.sv
