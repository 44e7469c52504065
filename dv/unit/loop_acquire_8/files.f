-f rtl/crz_pkgif.f
-f rtl/loops/loops.f
dv/unit/loop_tb/tb_loops_acquire.sv
-GLANES=8
--top-module tb_loops_acquire
