-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ram/sim_models.f
-f rtl/ldpc/ldpc.f
dv/unit/ldpc_common/crz_ldpc_decoder_tb.sv
dv/unit/ldpc_common/ldpc_tb_ref.c
dv/model/read_ldpc.c
dv/model/read_layout.c
-GZ=8
--top-module crz_ldpc_decoder_tb
