rtl/format/crz_format_preamble.sv
rtl/format/crz_format_sync.sv
rtl/format/crz_format_frame.sv
rtl/format/crz_format_erase.sv
rtl/format/crz_format.sv
rtl/format/crz_format_checker.sv
