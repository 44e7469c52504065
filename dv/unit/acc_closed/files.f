dv/top/rd_common/crz_acc_dpi_pkg.sv
dv/unit/acc_closed/acc_check_tb.sv
dv/accuracy/crz_accuracy.c
-f dv/model/read_model.f
--top-module acc_check_tb
