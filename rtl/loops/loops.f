rtl/loops/crz_gain_loop.sv
rtl/loops/crz_timing_loop.sv
rtl/loops/crz_loops_checker.sv
