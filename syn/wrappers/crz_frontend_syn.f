-f rtl/crz_pkgif.f
-f rtl/frontend/frontend.f
syn/wrappers/crz_frontend_syn.sv
