-f rtl/crz_pkgif.f
rtl/top/crz_status_merge.sv
dv/unit/out_merge/crz_merge_tb.sv
--top-module crz_merge_tb
