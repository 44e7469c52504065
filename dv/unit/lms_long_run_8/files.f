-GLANES=8
dv/top/rd_common/crz_acc_dpi_pkg.sv
dv/unit/lms_long_run_8/lms_long_run_tb.sv
dv/accuracy/crz_accuracy.c
-f dv/model/read_model.f
--top-module lms_long_run_tb
