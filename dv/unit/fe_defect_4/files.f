-f rtl/crz_pkgif.f
-f rtl/frontend/frontend.f
dv/unit/fe_tb/tb_frontend.sv
-GLANES=4
--top-module tb_frontend
