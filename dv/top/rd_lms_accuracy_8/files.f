-f rtl/crz_pkgif.f
-f rtl/frontend/frontend.f
-f rtl/equalizer/equalizer.f
-f rtl/fdts/fdts.f
-GLANES=8
dv/tb/crz_tb_dpi_pkg.sv
dv/top/rd_common/crz_rd_dpi_pkg.sv
dv/top/rd_common/crz_acc_dpi_pkg.sv
dv/top/rd_common/crz_rd_live_tb.sv
-f dv/model/read_model.f
dv/accuracy/crz_accuracy.c
--top-module crz_rd_live_tb
