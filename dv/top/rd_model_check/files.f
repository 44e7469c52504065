-f dv/model/read_model.f
dv/model/read_selfcheck.c
dv/top/rd_model_check/rd_model_check_tb.sv
--top-module rd_model_check_tb
