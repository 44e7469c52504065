-f rtl/crz_pkgif.f
-f rtl/loops/loops.f
+incdir+dv/unit/loop_tb
dv/unit/loop_tb/crz_loop_units.sv
dv/unit/loop_tb/tb_loops.sv
dv/unit/loop_tb/tb_loops_acquire.sv
dv/unit/loop_tb/crz_loop_benches.sv
--top-module crz_loop_benches
