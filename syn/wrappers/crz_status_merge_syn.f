-f rtl/crz_pkgif.f
rtl/top/crz_status_merge.sv
syn/wrappers/crz_status_merge_syn.sv
