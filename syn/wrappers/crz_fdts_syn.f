-f rtl/crz_pkgif.f
-f rtl/fdts/fdts.f
syn/wrappers/crz_fdts_syn.sv
