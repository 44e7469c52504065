-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
rtl/format/crz_format_frame.sv
syn/wrappers/crz_format_frame_syn.sv
