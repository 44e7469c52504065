-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ldpc/ldpc.f
syn/wrappers/crz_ldpc_decoder_syn.sv
