-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/format/format.f
syn/wrappers/crz_format_syn.sv
