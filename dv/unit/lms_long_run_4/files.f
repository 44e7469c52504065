-GLANES=4
dv/top/rd_common/crz_acc_dpi_pkg.sv
dv/unit/lms_long_run_8/lms_long_run_tb.sv
dv/accuracy/crz_accuracy.c
dv/model/read_layout.c
dv/model/read_output.c
dv/model/read_sova.c
dv/model/read_live.c
dv/model/read_lms.c
dv/model/read_loops.c
dv/model/read_format.c
dv/model/read_ldpc.c
dv/model/read_chain.c
dv/model/wr_model.c
dv/model/chan_medium.c
dv/model/chan_float.c
--top-module lms_long_run_tb
