-f rtl/crz_pkgif.f
-f rtl/loops/loops.f
dv/unit/loop_tb/tb_loops.sv
-GLANES=8
--top-module tb_loops
