-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ram/sim_models.f
-f rtl/format/format.f
-GLANES=4
dv/unit/fmt_common/crz_fmt_tb.sv
--top-module crz_fmt_tb
