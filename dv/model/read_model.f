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
dv/model/chan_check.c
