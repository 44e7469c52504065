-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ram/sim_models.f
-f rtl/ldpc/ldpc.f
dv/unit/ldpc_common/crz_ldpc_app_mem_tb.sv
--top-module crz_ldpc_app_mem_tb
