-f rtl/crz_pkgif.f
-f rtl/modcode/modcode.f
dv/unit/mod_exhaustive/tb_mod_exhaustive.sv
--top-module tb_mod_exhaustive
