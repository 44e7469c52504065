-f rtl/crz_pkgif.f
-f rtl/equalizer/equalizer.f
syn/wrappers/crz_equalizer_syn.sv
