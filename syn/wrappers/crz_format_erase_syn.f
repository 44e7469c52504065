-f rtl/crz_pkgif.f
rtl/format/crz_format_erase.sv
syn/wrappers/crz_format_erase_syn.sv
