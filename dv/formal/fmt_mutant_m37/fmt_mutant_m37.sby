[tasks]
prove8 prove lanes8
prove4 prove lanes4
cover8 cover lanes8
cover4 cover lanes4

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8
timeout 420

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 plant.py mutants.tsv M37 crz_format.sv crz_format_mutant.sv --module crz_format_mutant
lanes8: read_slang -G LANES=8 --top crz_format_equiv_formal crz_pkg.sv crz_cfg_if.sv crz_gate_if.sv crz_decision_if.sv crz_acq_if.sv crz_frame_if.sv crz_fmt_mgr_if.sv crz_ram_1r1w.sv crz_format_preamble.sv crz_format_sync.sv crz_format_frame.sv crz_format_erase.sv crz_format.sv crz_format_mutant.sv crz_format_equiv_formal.sv
lanes4: read_slang -G LANES=4 --top crz_format_equiv_formal crz_pkg.sv crz_cfg_if.sv crz_gate_if.sv crz_decision_if.sv crz_acq_if.sv crz_frame_if.sv crz_fmt_mgr_if.sv crz_ram_1r1w.sv crz_format_preamble.sv crz_format_sync.sv crz_format_frame.sv crz_format_erase.sv crz_format.sv crz_format_mutant.sv crz_format_equiv_formal.sv
prep -top crz_format_equiv_formal
flatten
opt -full
memory_map
opt -full
wreduce
opt -full

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/if/crz_cfg_if.sv
../../../rtl/if/crz_gate_if.sv
../../../rtl/if/crz_decision_if.sv
../../../rtl/if/crz_acq_if.sv
../../../rtl/if/crz_frame_if.sv
../../../rtl/if/crz_fmt_mgr_if.sv
../../../rtl/ram/crz_ram_1r1w.sv
../../../rtl/format/crz_format_preamble.sv
../../../rtl/format/crz_format_sync.sv
../../../rtl/format/crz_format_frame.sv
../../../rtl/format/crz_format_erase.sv
../../../rtl/format/crz_format.sv
../../mutants/mutants.tsv
../../mutants/plant.py
crz_format_equiv_formal.sv
