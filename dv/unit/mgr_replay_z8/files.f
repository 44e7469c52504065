-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ram/sim_models.f
-f rtl/manager/manager.f
-GLANES=8
-GZ=8
-GSLOTS=2
dv/unit/mgr_common/crz_mgr_tb.sv
--top-module crz_mgr_tb
