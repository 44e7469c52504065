[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top crz_mgr_desc_formal crz_pkg.sv crz_manager_desc.sv crz_mgr_desc_formal.sv
prep -top crz_mgr_desc_formal

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/manager/crz_manager_desc.sv
crz_mgr_desc_formal.sv
