# Synthesis and layout through the OpenROAD flow scripts

ROOT := $(abspath ..)
WORK := $(ROOT)/build/orfs
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
export TMPDIR := /tmp

# Layout pieces and their parameters
PIECE_TABLE_ONLY := 1
include $(ROOT)/syn/config.mk

# Pieces that are synthesized and run at gate level, laid out or not
ALL_PIECES := $(PNR_PIECES) $(filter-out $(PNR_PIECES),$(SYNTH_PIECES))

# Full builds for synthesis: name, file list and macros
SYNTH_BLOCKS := crz_rdc8 crz_rdc4
crz_rdc8_FLIST := rtl/crz_rdc8.f
crz_rdc8_MACROS := $(ALL_MACROS)
crz_rdc4_FLIST := rtl/crz_rdc4.f
crz_rdc4_MACROS := $(ALL_MACROS)
crz_sd_engine_syn_FLIST := syn/wrappers/crz_sd_engine_syn.f


.PHONY: synth synth-units synth-group synth-engine pnr $(addprefix synth-,$(SYNTH_BLOCKS)) \
	$(addprefix pnr-,$(PNR_PIECES)) $(addprefix synth-,$(ALL_PIECES))

flow = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(WORK)/$(1) \
	BLOCK=$(1) BLOCK_FLIST="$($(1)_FLIST)" MACROS="$($(1)_MACROS)" NUM_CORES=$(NUM_CORES)

# Synthesize each build at full size and time it before placement, unit by unit
synth: $(addprefix synth-,$(SYNTH_BLOCKS))

$(addprefix synth-,$(SYNTH_BLOCKS)): synth-%:
	$(call flow,$*) synth
	$(call flow,$*) run RUN_SCRIPT=$(ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=unit_report \
		REPORT_KIND=units REPORT_ODB=1_synth.odb REPORT_SDC=1_synth.sdc
	grep '^unit_report' $(WORK)/$*/logs/asap7/$*/base/unit_report.log

# Units of crz_core by instance, in the groups that are synthesized together. A group is
# synthesized in the real top, so each unit keeps the parameters of its build, and every other
# unit is replaced by a stub (syn/unit_stub.tcl).
UNITS := u_control u_gate u_status_merge u_read_output u_write_path u_frontend u_loop_acq \
	u_loop_error u_gain_loop u_timing_loop u_format u_equalizer u_fdts u_detector \
	u_live_detector u_replay_detector u_sector_manager u_decoder
GROUP_misc := u_control u_gate u_status_merge u_read_output u_write_path u_frontend u_loop_acq \
	u_loop_error u_gain_loop u_timing_loop u_format
GROUP_datapath := u_equalizer u_fdts
GROUP_live := u_live_detector u_detector
GROUP_replay := u_replay_detector
GROUP_manager := u_sector_manager
GROUP_decoder := u_decoder
# The loops alone, for a quick timing check of the acquisition path
GROUP_loops := u_loop_acq u_gain_loop u_timing_loop u_loop_error
# The soft-detector engines of a group are stubbed too, and one engine of the build is
# synthesized on its own in a wrapper, because every engine is the same module with the same
# parameters and mapping each uniquified copy did not finish in an hour
GROUP_live_PARTS := g_engine.u_engine
GROUP_replay_PARTS := g_engine.u_engine
crz_rdc8_ENGINE_PARAMS := LANES 8 SHARED 0
crz_rdc4_ENGINE_PARAMS := LANES 4 SHARED 1
crz_rdc8_GROUPS := misc decoder live manager datapath replay
crz_rdc4_GROUPS := misc decoder live manager datapath
GROUPS ?= $($(BLOCK)_GROUPS)

# Address-space limit in KiB of every synthesis run, so that a run dies instead of taking the
# machine's memory
SYNTH_MEMORY_CAP ?= 14000000

# Map the unit runs with the flow's area script, because its speed script spent over 15 minutes
# of a loaded machine on the smallest group
UNIT_ABC_AREA ?= 1
UNIT_TABLE = $(WORK)/$(BLOCK)-units.txt

# Command put in front of each group run, for example a wrapper that waits for free memory
UNIT_RUN ?=

# Table row of a failed run, which names a run that ran out of memory under the cap
unit_failure = unit_report $(1) FAILED$$(grep -qsE 'bad_alloc|[Oo]ut of memory|Cannot allocate' \
	$(2)/logs/asap7/*/base/*.log && echo " out of memory under the cap of $(SYNTH_MEMORY_CAP) KiB")

# Synthesize one build group by group, one run at a time, with the other units stubbed
synth-units:
	@test -n "$(GROUPS)" || (echo "synth-units: set BLOCK to crz_rdc8 or crz_rdc4"; exit 1)
	mkdir -p $(WORK)
	rm -f $(UNIT_TABLE)
	$(if $(strip $(foreach group,$(GROUPS),$(GROUP_$(group)_PARTS))),$(UNIT_RUN) $(MAKE) \
		--no-print-directory synth-engine BLOCK=$(BLOCK) \
		|| echo "$(call unit_failure,engine,$(ENGINE_WORK))" >> $(UNIT_TABLE))
	$(foreach group,$(GROUPS),$(UNIT_RUN) $(MAKE) --no-print-directory synth-group BLOCK=$(BLOCK) \
		GROUP=$(group) || echo "$(call unit_failure,$(group),$(WORK)/$(BLOCK)-$(group))" \
		>> $(UNIT_TABLE);)
	@echo "synth-units: $(BLOCK) cells, area, macros and worst setup slack at WC before placement"
	@cat $(UNIT_TABLE)
	@! grep -q FAILED $(UNIT_TABLE)

synth-group: export UNIT_STUBS = $(filter-out $(GROUP_$(GROUP)),$(UNITS))
synth-group: export UNIT_PART_STUBS = $(GROUP_$(GROUP)_PARTS)
synth-group: export SYNTH_CANONICALIZE_TCL = $(ROOT)/syn/unit_stub.tcl
synth-group:
	@echo "synth-group: $(BLOCK) group $(GROUP), stubbed: $(UNIT_STUBS) $(UNIT_PART_STUBS)"
	rm -rf $(WORK)/$(BLOCK)-$(GROUP)
	ulimit -v $(SYNTH_MEMORY_CAP); $(call flow,$(BLOCK)) WORK_HOME=$(WORK)/$(BLOCK)-$(GROUP) \
		ABC_AREA=$(UNIT_ABC_AREA) synth
	ulimit -v $(SYNTH_MEMORY_CAP); $(call flow,$(BLOCK)) WORK_HOME=$(WORK)/$(BLOCK)-$(GROUP) \
		run RUN_SCRIPT=$(ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=unit_report REPORT_KIND=units \
		REPORT_ODB=1_synth.odb REPORT_SDC=1_synth.sdc
	grep '^unit_report' $(WORK)/$(BLOCK)-$(GROUP)/logs/asap7/$(BLOCK)/base/unit_report.log \
		| sed 's/^unit_report/unit_report $(GROUP)/' >> $(UNIT_TABLE)
	grep -h 'Peak memory' $(WORK)/$(BLOCK)-$(GROUP)/logs/asap7/$(BLOCK)/base/1_2_yosys.log \
		| tail -1 | sed 's/.*Peak memory: /unit_report $(GROUP) yosys peak memory /' >> $(UNIT_TABLE)

# Synthesize one soft-detector engine with the parameters of a build, in a wrapper that
# registers every port
ENGINE_WORK = $(WORK)/$(BLOCK)-engine
ENGINE_LOGS = $(ENGINE_WORK)/logs/asap7/crz_sd_engine_syn/base

synth-engine:
	@test -n "$($(BLOCK)_ENGINE_PARAMS)" || (echo "synth-engine: set BLOCK to crz_rdc8 or crz_rdc4"; exit 1)
	@echo "synth-engine: $(BLOCK) engine with $($(BLOCK)_ENGINE_PARAMS)"
	mkdir -p $(WORK)
	rm -rf $(ENGINE_WORK)
	ulimit -v $(SYNTH_MEMORY_CAP); $(call flow,crz_sd_engine_syn) WORK_HOME=$(ENGINE_WORK) \
		VERILOG_TOP_PARAMS="$($(BLOCK)_ENGINE_PARAMS)" ABC_AREA=$(UNIT_ABC_AREA) synth
	ulimit -v $(SYNTH_MEMORY_CAP); $(call flow,crz_sd_engine_syn) WORK_HOME=$(ENGINE_WORK) \
		run RUN_SCRIPT=$(ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=unit_report REPORT_KIND=units \
		REPORT_ODB=1_synth.odb REPORT_SDC=1_synth.sdc
	grep '^unit_report' $(ENGINE_LOGS)/unit_report.log \
		| sed 's/^unit_report/unit_report engine/' >> $(UNIT_TABLE)
	grep -h 'Peak memory' $(ENGINE_LOGS)/1_2_yosys.log | tail -1 \
		| sed 's/.*Peak memory: /unit_report engine yosys peak memory /' >> $(UNIT_TABLE)

# Synthesize one piece alone in its layout folder, where pnr-<piece> and gls-<piece> pick up the
# netlist, and print its cell count and the worst setup slack at WC before placement, per sub-unit
$(addprefix synth-,$(ALL_PIECES)): synth-%:
	mkdir -p $(WORK)
	ulimit -v $(SYNTH_MEMORY_CAP); $(call flow,$*) synth
	grep -hE '^ +[0-9]+ +[0-9.E+]+ +($*|cells)$$|Chip area for (top )?module|Peak memory' \
		$(WORK)/$*/reports/asap7/$*/base/synth_stat.txt $(WORK)/$*/logs/asap7/$*/base/1_2_yosys.log \
		| sed 's/^ */synth-$*: /'
	$(MAKE) --no-print-directory synth-report-$*

# Time a synthesized piece at the slow corner before placement, per sub-unit of its wrapper
synth-report-%:
	ulimit -v $(SYNTH_MEMORY_CAP); $(call flow,$*) run RUN_SCRIPT=$(ROOT)/syn/report.tcl \
		RUN_LOG_NAME_STEM=unit_report REPORT_KIND=units REPORT_ODB=1_synth.odb REPORT_SDC=1_synth.sdc
	grep '^unit_report' $(WORK)/$*/logs/asap7/$*/base/unit_report.log \
		| sed 's/^unit_report:* */synth-$*: /'

# Address-space limit in KiB of a layout run. Only one layout runs at a time, because about
# 60,000 cells take 18 GB in routing.
PNR_MEMORY_CAP ?= 20000000
PNR_WORK := $(ROOT)/build/pnr

# Lay out every piece, one after the other, and fail if any piece fails
pnr:
	mkdir -p $(PNR_WORK)
	rm -f $(PNR_WORK)/summary.txt
	$(foreach piece,$(PNR_PIECES),if $(MAKE) --no-print-directory pnr-$(piece); then \
		echo "pnr $(piece) passed" >> $(PNR_WORK)/summary.txt; else \
		echo "pnr $(piece) FAILED" >> $(PNR_WORK)/summary.txt; fi;)
	@echo "pnr: sign-off results"
	@cat $(PNR_WORK)/summary.txt
	@! grep -q FAILED $(PNR_WORK)/summary.txt

# Route one piece, report its routing state and corners, and check them. The check runs even
# when a flow step fails, so a failed piece still shows its figures.
$(addprefix pnr-,$(PNR_PIECES)): pnr-%:
	mkdir -p $(PNR_WORK)
	ulimit -v $(PNR_MEMORY_CAP); $(call flow,$*) finish; echo $$? > $(PNR_WORK)/$*.flow_status
	-ulimit -v $(PNR_MEMORY_CAP); $(call flow,$*) run RUN_SCRIPT=$(ROOT)/syn/report.tcl \
		RUN_LOG_NAME_STEM=report REPORT_KIND=signoff REPORT_ODB=6_final.odb REPORT_SDC=6_final.sdc
	python3 $(ROOT)/syn/check_pnr.py $(WORK)/$* $*
	test "$$(cat $(PNR_WORK)/$*.flow_status)" = 0 || { echo "pnr-$*: FAILED in the flow"; exit 1; }

# Gate-level simulation of the layout or synthesis netlist at zero delay
GLS_WORK := $(ROOT)/build/gls
GLS_SEED ?= 1
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GLS_CELL_DIR)/empty.v
MOD_VECTORS := $(GLS_WORK)/mod_vectors
FDTS_VECTORS := $(GLS_WORK)/fdts_vectors
ACS_VECTORS := $(GLS_WORK)/acs_vectors
VERILATOR_ROOT ?= $(shell verilator --getenv VERILATOR_ROOT)

# Testbench, defines and vector command of each piece
crz_mod_encoder_GLS_TB := crz_gls_mod_tb.sv
crz_mod_encoder_GLS_DEFINES := -D GLS_MOD_ENCODER
crz_mod_encoder_GLS_VECTORS := $(MOD_VECTORS) encoder
crz_mod_decoder_GLS_TB := crz_gls_mod_tb.sv
crz_mod_decoder_GLS_DEFINES := -D GLS_MOD_DECODER
crz_mod_decoder_GLS_VECTORS := $(MOD_VECTORS) decoder
crz_fdts_syn_GLS_TB := crz_gls_fdts_tb.sv
crz_fdts_syn_GLS_DEFINES := -D GLS_LANES=4
crz_fdts_syn_GLS_VECTORS := $(FDTS_VECTORS) 4 $(GLS_SEED)
crz_control_syn_GLS_TB := crz_gls_control_tb.sv
crz_control_syn_GLS_MODELS := rtl/ram/sim/fakeram7_256x32.sv
crz_sd_acs_syn_GLS_TB := crz_gls_acs_tb.sv
crz_sd_acs_syn_GLS_VECTORS := $(ACS_VECTORS) $(GLS_SEED)

# Unit tests that also run on the netlist, the file list of the unit that they leave out, and
# the module that puts the netlist behind the unit's own ports
crz_fdts_syn_UNIT_TESTS := dv/unit/fdts_random_4 dv/unit/fdts_start_4
crz_fdts_syn_UNIT_RTL := rtl/fdts/fdts.f
crz_fdts_syn_ADAPTER := syn/gls/crz_fdts_netlist.sv
# The zone unit test reads signals inside the register block, which the netlist does not keep
crz_control_syn_UNIT_TESTS := dv/unit/control_apb dv/unit/control_regs dv/unit/control_stats
crz_control_syn_UNIT_RTL := rtl/control/control.f
crz_control_syn_ADAPTER := syn/gls/crz_control_netlist.sv
# Every engine of the live detector takes an ACS netlist. The ACS checker stays out, because it
# reads a flop that the netlist does not keep.
crz_sd_acs_syn_UNIT_TESTS := dv/unit/sd_live_8
crz_sd_acs_syn_UNIT_RTL := rtl/soft/soft.f
crz_sd_acs_syn_STITCH := 1
# The BMU and SOVA pieces hold only some of their slices or rows, so in the live detector one
# netlist copy of the slice or row (_STITCH_MODULE) takes the place of every slice or row of every
# engine, and the rest of the BMU or SOVA stays RTL. Each whole piece netlist is released from
# reset from unknown state in Icarus (_XSTART_OUTPUTS, bit 29 of a tag is its valid bit).
crz_sd_bmu_syn_UNIT_TESTS := dv/unit/sd_live_8
crz_sd_bmu_syn_UNIT_RTL := rtl/soft/soft.f
crz_sd_bmu_syn_STITCH_MODULE := crz_sd_bmu_slice
crz_sd_bmu_syn_XSTART_OUTPUTS := out_tag[29]
crz_sd_sova_syn_UNIT_TESTS := dv/unit/sd_live_8
crz_sd_sova_syn_UNIT_RTL := rtl/soft/soft.f
crz_sd_sova_syn_STITCH_MODULE := crz_sd_sova_row
crz_sd_sova_syn_XSTART_OUTPUTS := out_tag[29]

# Every engine of the live or shared detector takes a window netlist, and the replay detector a
# dispatch and a reorder netlist. The shared detector has two dispatch and two reorder
# instances with different parameters, so its dispatch and reorder pieces get the reset check
# only.
SD_WINDOW_CONTROL := store_state half_state read_tag[29] acs_tag[29]
crz_sd_window_syn_UNIT_TESTS := dv/unit/sd_live_8
crz_sd_window_syn_UNIT_RTL := rtl/soft/soft.f
crz_sd_window_syn_STITCH := 1
crz_sd_window_syn_XSTART_OUTPUTS := $(SD_WINDOW_CONTROL)
crz_sd_window4_syn_UNIT_TESTS := dv/unit/sd_shared_4
crz_sd_window4_syn_UNIT_RTL := rtl/soft/soft.f
crz_sd_window4_syn_STITCH := 1
crz_sd_window4_syn_XSTART_OUTPUTS := $(SD_WINDOW_CONTROL)

SD_DISPATCH_CONTROL := ready alloc cur_en prev_en prev_done cur_done conflict length_error
crz_sd_dispatch_syn_UNIT_TESTS := dv/unit/sd_replay_8
crz_sd_dispatch_syn_UNIT_RTL := rtl/soft/soft.f
crz_sd_dispatch_syn_STITCH := 1
crz_sd_dispatch_syn_XSTART_OUTPUTS := $(SD_DISPATCH_CONTROL)
crz_sd_dispatch4_syn_XSTART_OUTPUTS := $(SD_DISPATCH_CONTROL)

SD_REORDER_CONTROL := rd_free out_valid out_first out_last
crz_sd_reorder_syn_UNIT_TESTS := dv/unit/sd_replay_8
crz_sd_reorder_syn_UNIT_RTL := rtl/soft/soft.f
crz_sd_reorder_syn_STITCH := 1
crz_sd_reorder_syn_XSTART_OUTPUTS := $(SD_REORDER_CONTROL)
crz_sd_reorder4_syn_XSTART_OUTPUTS := $(SD_REORDER_CONTROL)

# Both loop benches run on each loop netlist with the other loops in RTL. The loop checkers stay
# out, because they bind into the loops and read their internal signals.
LOOP_BENCH_FILES := $(shell cat $(ROOT)/dv/unit/loop_tb/loop_benches.f)
loop_keep = $(subst -f rtl/loops/loops.f,$(filter-out $(1) rtl/loops/crz_loops_checker.sv \
	rtl/loops/crz_loop_error_checker.sv,$(shell cat $(ROOT)/rtl/loops/loops.f)),$(LOOP_BENCH_FILES))
LOOP_UNIT_TESTS := dv/unit/loop_acquire_8 dv/unit/loop_random_8
crz_loop_acq_syn_UNIT_TESTS := $(LOOP_UNIT_TESTS)
crz_loop_acq_syn_UNIT_RTL := dv/unit/loop_tb/loop_benches.f
crz_loop_acq_syn_UNIT_KEEP := $(call loop_keep,rtl/loops/crz_loop_acq.sv)
crz_loop_acq_syn_ADAPTER := syn/gls/crz_loop_acq_netlist.sv
crz_loop_acq_syn_XSTART_OUTPUTS := est_start_frozen est_sector_frozen est_fit est_freq_load est_gain_load \
	est_dd_ready est_dd_settled est_same_sector
# Each estimator sub-unit runs the loop benches on its netlist with the rest of the estimator in
# RTL. The reset check of the window leaves out its window tests (window_like, window_balanced,
# gain_steady), which compare sliding sums and codes of the data. A sliding sum that takes in an
# unknown sample never drops it in simulation, although the sum is exact C clocks later in
# silicon, and the estimator reads these tests only under a verdict, which reset clears.
$(foreach sub,window reference fit gain refit,$(eval crz_loop_acq_$(sub)_syn_UNIT_TESTS := $(LOOP_UNIT_TESTS)))
$(foreach sub,window reference fit gain refit,$(eval crz_loop_acq_$(sub)_syn_UNIT_RTL := \
	dv/unit/loop_tb/loop_benches.f))
$(foreach sub,window reference fit gain refit,$(eval crz_loop_acq_$(sub)_syn_UNIT_KEEP := \
	$(call loop_keep,rtl/loops/crz_loop_acq_$(sub).sv)))
$(foreach sub,window reference fit gain refit,$(eval crz_loop_acq_$(sub)_syn_ADAPTER := \
	syn/gls/crz_loop_acq_$(sub)_netlist.sv))
crz_loop_acq_window_syn_XSTART_OUTPUTS := window_flagged clock_flag
crz_loop_acq_reference_syn_XSTART_OUTPUTS := stage_d_like
crz_loop_acq_fit_syn_XSTART_OUTPUTS := fit freq_load
crz_loop_acq_gain_syn_XSTART_OUTPUTS := gain_load
crz_loop_acq_refit_syn_XSTART_OUTPUTS := refit_load
crz_timing_loop_syn_UNIT_TESTS := $(LOOP_UNIT_TESTS)
crz_timing_loop_syn_UNIT_RTL := dv/unit/loop_tb/loop_benches.f
crz_timing_loop_syn_UNIT_KEEP := $(call loop_keep,rtl/loops/crz_timing_loop.sv)
crz_timing_loop_syn_ADAPTER := syn/gls/crz_timing_loop_netlist.sv
crz_gain_loop_syn_UNIT_TESTS := $(LOOP_UNIT_TESTS)
crz_gain_loop_syn_UNIT_RTL := dv/unit/loop_tb/loop_benches.f
crz_gain_loop_syn_UNIT_KEEP := $(call loop_keep,rtl/loops/crz_gain_loop.sv)
crz_gain_loop_syn_ADAPTER := syn/gls/crz_gain_loop_netlist.sv
# The loops' codes are checked from unknown state, because they have no valid or strobe output
crz_timing_loop_syn_XSTART_OUTPUTS := phase_code freq est_applied_code
# Synthesis merges the timing loop's clear into the update logic, and in some flops of the
# integrator and the phase the mapped clear ANDs q with its own inverse, which Icarus leaves
# unknown from X. The reset proof decides for this piece, and the Icarus run is reported beside it.
crz_timing_loop_syn_XSTART_PROOF := 1
crz_gain_loop_syn_XSTART_OUTPUTS := gain_code est_gain_now

# Unit tests of the datapath, format, output and write pieces. The loop error runs the loop
# benches with the three loops in RTL, and the 5-lane equalizer runs both equalizer benches at
# its own lane count from syn/gls/units.
crz_gate_syn_UNIT_TESTS := dv/unit/gate_qual
crz_gate_syn_UNIT_RTL := rtl/top/crz_gate.sv
crz_gate_syn_ADAPTER := syn/gls/crz_gate_netlist.sv
crz_status_merge_syn_UNIT_TESTS := dv/unit/out_merge
crz_status_merge_syn_UNIT_RTL := rtl/top/crz_status_merge.sv
crz_status_merge_syn_ADAPTER := syn/gls/crz_status_merge_netlist.sv
crz_loop_error_syn_UNIT_TESTS := $(LOOP_UNIT_TESTS)
crz_loop_error_syn_UNIT_RTL := dv/unit/loop_tb/loop_benches.f
crz_loop_error_syn_UNIT_KEEP := $(call loop_keep,rtl/loops/crz_loop_error.sv)
crz_loop_error_syn_ADAPTER := syn/gls/crz_loop_error_netlist.sv
crz_frontend_syn_UNIT_TESTS := dv/unit/fe_defect_8
crz_frontend_syn_UNIT_RTL := rtl/frontend/frontend.f
crz_frontend_syn_ADAPTER := syn/gls/crz_frontend_netlist.sv
crz_frontend_syn_4_UNIT_TESTS := dv/unit/fe_defect_4
crz_frontend_syn_4_UNIT_RTL := rtl/frontend/frontend.f
crz_frontend_syn_4_ADAPTER := syn/gls/crz_frontend_netlist.sv
crz_read_output_syn_UNIT_TESTS := dv/unit/out_sector
crz_read_output_syn_UNIT_RTL := rtl/output/output.f
crz_read_output_syn_STITCH := 1
crz_write_path_syn_UNIT_TESTS := dv/unit/write_path
crz_write_path_syn_UNIT_RTL := rtl/write/write.f
crz_write_path_syn_UNIT_KEEP := rtl/write/crz_write_pkg.sv
crz_write_path_syn_ADAPTER := syn/gls/crz_write_path_netlist.sv
crz_format_syn_UNIT_TESTS := $(addprefix dv/unit/fmt_,erase_8 events_8 flagged_8 gates_8 mark_b_8 \
	missed_8 polarity_8 random_8 reset_8 restart_8 window_8)
crz_format_syn_UNIT_RTL := rtl/format/format.f
crz_format_syn_ADAPTER := syn/gls/crz_format_netlist.sv
crz_format_syn_4_UNIT_TESTS := $(addprefix dv/unit/fmt_,erase_4 events_4 flagged_4 gates_4 \
	mark_b_4 missed_4 polarity_4 random_4 reset_4 restart_4 window_4)
crz_format_syn_4_UNIT_RTL := rtl/format/format.f
crz_format_syn_4_ADAPTER := syn/gls/crz_format_netlist.sv
# The format pieces run the unit's tests with the rest of the unit in RTL. The top piece's
# netlist takes the RTL frame and erase sub-units in place of their stubs (_RTL_STUBS), with the
# parameters that the unit gives them (_STUB_PARAMS), 44 ring words at 8 lanes and 80 at 4. The
# format checker reads the frame queue by name, so it stays out of the frame piece's runs.
# Arguments: piece suffix, unit tests, stub parameters
define format_pieces
crz_format_top$(1)_syn_UNIT_TESTS := $(2)
crz_format_top$(1)_syn_UNIT_RTL := rtl/format/format.f
crz_format_top$(1)_syn_UNIT_KEEP := rtl/format/crz_format_frame.sv rtl/format/crz_format_erase.sv
crz_format_top$(1)_syn_ADAPTER := syn/gls/crz_format_netlist.sv
crz_format_top$(1)_syn_RTL_STUBS := $$(crz_format_top$(1)_syn_STUBS)
crz_format_top$(1)_syn_STUB_PARAMS := $(3)
crz_format_frame$(1)_syn_UNIT_DROP := rtl/format/crz_format_checker.sv
crz_format_frame$(1)_syn_UNIT_TESTS := $(2)
crz_format_frame$(1)_syn_UNIT_RTL := rtl/format/format.f
crz_format_frame$(1)_syn_STITCH := 1
crz_format_erase$(1)_syn_UNIT_TESTS := $(2)
crz_format_erase$(1)_syn_UNIT_RTL := rtl/format/format.f
crz_format_erase$(1)_syn_STITCH := 1
endef
$(eval $(call format_pieces,,$(crz_format_syn_UNIT_TESTS),LANES 8 DEPTH 44 ENTRY_W 4))
$(eval $(call format_pieces,4,$(crz_format_syn_4_UNIT_TESTS),LANES 4 DEPTH 80 ENTRY_W 4))
crz_equalizer_syn_UNIT_TESTS := syn/gls/units/eq_fir_5 syn/gls/units/eq_lms_5
crz_equalizer_syn_UNIT_RTL := dv/unit/eq_tb/eq_benches.f
crz_equalizer_syn_UNIT_KEEP := $(subst -f rtl/equalizer/equalizer.f,,$(shell cat \
	$(ROOT)/dv/unit/eq_tb/eq_benches.f))
crz_equalizer_syn_ADAPTER := syn/gls/crz_equalizer_netlist.sv

# Chip tests on a piece netlist (make gls-chip-<piece>), with the rest of the chip in RTL. The chip
# file list reaches the unit through nested lists, so it is expanded here without the unit's
# sources and checker.
chip_keep = $(shell cd $(ROOT) && python3 -c 'import sys; sys.path.insert(0, "syn/gls"); \
	import stitch_units; entries = []; stitch_units.expand_list(sys.argv[1], entries, set()); \
	print(" ".join(str(e) for e in entries if not str(e).endswith(tuple(sys.argv[2:]))))' $(1) $(2))
crz_write_path_syn_CHIP_TESTS := $(addprefix dv/top/,wr_back_to_back_8 wr_status_lost_8 wr_errors)
crz_write_path_syn_CHIP_RTL := dv/tb/chip_tb.f
crz_write_path_syn_CHIP_KEEP = $(call chip_keep,dv/tb/chip_tb.f,rtl/write/crz_write_path.sv \
	rtl/write/crz_write_path_checker.sv)

# Control outputs that must be known after reset from unknown state (syn/gls/xstart_tb.py)
crz_gate_syn_XSTART_OUTPUTS := zone_take rd_gate rd_start rd_ignore wr_gate wr_start wr_ignore \
	overlap_event
crz_status_merge_syn_XSTART_OUTPUTS := rd_status_ready wr_status_ready out_valid
crz_loop_error_syn_XSTART_OUTPUTS := err_update err_hold
# The acquisition flag is left out, because it belongs to the sample two clocks before it, like
# the erasure bits, and stays unknown for one clock after reset when the samples in reset were
# unknown
crz_frontend_syn_XSTART_OUTPUTS := fe_valid ta_flag events
crz_frontend_syn_4_XSTART_OUTPUTS := $(crz_frontend_syn_XSTART_OUTPUTS)
# The read stream's tlast is a bit of the FIFO word, which has no reset, and counts only with tvalid
crz_read_output_syn_XSTART_OUTPUTS := desc_ready desc_free_valid rd_tvalid status_valid
crz_write_path_syn_XSTART_OUTPUTS := wr_enable wr_nrz wr_precomp wr_tready status_valid \
	release_bank_valid status_lost
crz_format_syn_XSTART_OUTPUTS := acq_preamble acq_sync acq_sector_end frame_valid mgr_alloc_req \
	mgr_rec_valid release_bank_valid
crz_format_syn_4_XSTART_OUTPUTS := $(crz_format_syn_XSTART_OUTPUTS)
# The top piece's frame_valid comes from the stub of the frame sub-unit, which has no reset, so it
# is checked on the frame piece instead. The first and last flags and the erase summary count only
# with their valid or done.
crz_format_top_syn_XSTART_OUTPUTS := acq_preamble acq_sync acq_sector_end mgr_alloc_req \
	mgr_rec_valid release_bank_valid
crz_format_frame_syn_XSTART_OUTPUTS := frame_valid
crz_format_erase_syn_XSTART_OUTPUTS := done
crz_format_top4_syn_XSTART_OUTPUTS := $(crz_format_top_syn_XSTART_OUTPUTS)
crz_format_frame4_syn_XSTART_OUTPUTS := frame_valid
crz_format_erase4_syn_XSTART_OUTPUTS := done
crz_equalizer_syn_XSTART_OUTPUTS := eq_valid

GLS_UNIT_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) \
	$(GLS_CELL_DIR)/dff.v $(ROOT)/syn/gls/asap7_dff_verilator.v
GLS_VERILATOR_FLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

gls_results = $(WORK)/$(1)/results/asap7/$(1)/base
gls_adapter = $(if $($(1)_STITCH)$($(1)_STITCH_MODULE),-f $(GLS_WORK)/$(1)/adapter/files.f,$($(1)_ADAPTER))

# Netlist of a piece: GLS_NETLIST if given (for example the 6_final.v of a layout run in another
# tree), else the layout netlist, else the synthesis netlist
GLS_NETLIST ?=
pick_netlist = if test -n "$(GLS_NETLIST)"; then netlist=$(GLS_NETLIST); test -f $$netlist || \
	{ echo "gls-$(1): FAILED, no netlist $$netlist"; exit 1; }; else \
	netlist=$(call gls_results,$(1))/6_final.v; test -f $$netlist || \
	netlist=$(call gls_results,$(1))/1_2_yosys.v; fi

.PHONY: gls $(addprefix gls-,$(ALL_PIECES))

# Run every piece, one at a time, and fail if any piece fails or has no testbench
gls:
	mkdir -p $(GLS_WORK)
	rm -f $(GLS_WORK)/summary.txt
	$(foreach piece,$(ALL_PIECES),if $(MAKE) --no-print-directory gls-$(piece); then \
		echo "gls $(piece) passed" >> $(GLS_WORK)/summary.txt; else \
		echo "gls $(piece) FAILED" >> $(GLS_WORK)/summary.txt; fi;)
	@echo "gls: gate-level results"
	@cat $(GLS_WORK)/summary.txt
	@! grep -q FAILED $(GLS_WORK)/summary.txt

# Build the vector writers. The modulation writer runs the write-path model, and its DPI
# wrappers are dropped at link time, so it needs no simulator runtime.
$(MOD_VECTORS): $(ROOT)/syn/gls/mod_vectors.c $(ROOT)/dv/model/wr_model.c
	mkdir -p $(GLS_WORK)
	cc -O2 -I$(ROOT)/dv/model -I$(VERILATOR_ROOT)/include/vltstd -ffunction-sections \
		-fdata-sections $^ -Wl,--gc-sections -o $@

$(FDTS_VECTORS): $(ROOT)/syn/gls/fdts_vectors.c
	mkdir -p $(GLS_WORK)
	cc -O2 $^ -o $@

$(ACS_VECTORS): $(ROOT)/syn/gls/acs_vectors.c $(ROOT)/dv/model/read_sova.c $(ROOT)/dv/model/read_layout.c
	mkdir -p $(GLS_WORK)
	cc -O2 -I$(ROOT)/dv/model $^ -lm -o $@

# Take the layout netlist if there is one, else the synthesis netlist, and synthesize only when
# neither exists, under the synthesis memory cap. A piece runs its Icarus testbench, its reset
# check from unknown state, its unit tests or several of them, and fails when it has none.
$(addprefix gls-,$(ALL_PIECES)): gls-%: $(MOD_VECTORS) $(FDTS_VECTORS) $(ACS_VECTORS)
	@test -n "$($*_GLS_TB)$($*_UNIT_TESTS)$($*_XSTART_OUTPUTS)" || \
		{ echo "gls-$*: FAILED, no gate-level testbench for $*"; exit 1; }
	test -n "$(GLS_NETLIST)" || test -f $(call gls_results,$*)/6_final.v || \
		test -f $(call gls_results,$*)/1_2_yosys.v || $(MAKE) --no-print-directory synth-$*
	$(if $($*_GLS_TB),$(MAKE) --no-print-directory gls-icarus-$*,@echo "gls-$*: no Icarus testbench")
	$(if $($*_UNIT_TESTS),$(MAKE) --no-print-directory gls-unit-$*)
	$(if $($*_XSTART_OUTPUTS),$(MAKE) --no-print-directory gls-xstart-$*)

# Hold reset with every other input unknown and no flop initialized, then check that the piece's
# control outputs are 0 or 1 on each of the next 64 clocks. For a piece with _XSTART_PROOF the
# reset proof below must pass, and it settles any output that Icarus leaves unknown.
gls-xstart-%:
	mkdir -p $(GLS_WORK)/$*
	$(call pick_netlist,$*); \
	echo "gls-xstart-$*: netlist $$netlist"; \
	python3 $(ROOT)/syn/gls/xstart_tb.py --netlist $$netlist --module $(or $($*_TOP),$*) \
		--check $($*_XSTART_OUTPUTS) --out $(GLS_WORK)/$*/xstart_tb.v && \
	iverilog -g2012 -gno-specify -o $(GLS_WORK)/$*/xstart.vvp $(GLS_WORK)/$*/xstart_tb.v \
		$$netlist $(GLS_CELLS) $(wildcard $(ROOT)/rtl/ram/sim/*.sv)
	vvp -n $(GLS_WORK)/$*/xstart.vvp | tee $(GLS_WORK)/$*/xstart.log
	$(if $($*_XSTART_PROOF),rm -f $(GLS_WORK)/$*/proof.log; $(MAKE) --no-print-directory \
		gls-proof-$* && grep -q '^reset-proof: .*PASSED$$' $(GLS_WORK)/$*/proof.log)
	grep -q '^GLS PASSED' $(GLS_WORK)/$*/xstart.log $(if $($*_XSTART_PROOF),|| echo \
		"gls-xstart-$*: the unknown outputs of the Icarus run are settled by the reset proof")

# Prove on the netlist that two copies, started from any states and held in reset with any inputs,
# agree in every flop and output after the reset and one clock of common inputs. The cells take
# their logic from the liberty functions of the PDK.
GLS_PROOF_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
	AO_RVT_TT_nldm_211120.lib.gz OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz \
	INVBUF_RVT_TT_nldm_220122.lib.gz SEQ_RVT_TT_nldm_220123.lib)

gls-proof-%:
	mkdir -p $(GLS_WORK)/$*
	$(call pick_netlist,$*); \
	echo "gls-proof-$*: netlist $$netlist"; \
	python3 $(ROOT)/syn/gls/reset_proof.py --netlist $$netlist --module $(or $($*_TOP),$*) \
		--liberty $(GLS_PROOF_LIBS) --out $(GLS_WORK)/$*/proof > $(GLS_WORK)/$*/proof.log 2>&1; \
	status=$$?; cat $(GLS_WORK)/$*/proof.log; exit $$status

# Run the Icarus testbench of a piece from unknown state. Icarus prints a "sorry" for the ifnone
# edge paths of the SEQ cells. Those paths carry timing only, which -gno-specify leaves out.
gls-icarus-%:
	mkdir -p $(GLS_WORK)/$*
	$(if $($*_GLS_VECTORS),$($*_GLS_VECTORS) > $(GLS_WORK)/$*/vectors.txt)
	$(call pick_netlist,$*); \
	echo "gls-$*: netlist $$netlist"; \
	iverilog -g2012 -gno-specify -I$(ROOT)/syn/gls $($*_GLS_DEFINES) -o $(GLS_WORK)/$*/sim.vvp \
		$(ROOT)/syn/gls/$($*_GLS_TB) $$netlist $(GLS_CELLS) \
		$(addprefix $(ROOT)/,$($*_GLS_MODELS))
	vvp -n $(GLS_WORK)/$*/sim.vvp +vectors=$(GLS_WORK)/$*/vectors.txt +seed=$(GLS_SEED) \
		| tee $(GLS_WORK)/$*/gls.log
	grep -q '^GLS PASSED' $(GLS_WORK)/$*/gls.log

# Build each unit test of a piece on its netlist in Verilator and run every seed of the test with
# its plusargs, or seed 1 when the test lists none, as the test runner does. The flops start from
# random values, as in the unit runs. The unit's file list is swapped for
# the files of it that stay (_UNIT_KEEP), if any. The adapter of a piece with _STITCH is written
# first from the piece wrapper. A piece with _STITCH_MODULE gives one netlist copy of that
# sub-module to every RTL instance of it instead, and the rest of the unit stays RTL. That copy is
# verilated once as a hierarchical block.
# A piece with _RTL_STUBS takes the RTL sub-units back in place of the stubs in its netlist, and
# the checkers of _UNIT_DROP are left out of a piece with _STITCH. A layout netlist is flat, so
# its stubs are read from the synthesis netlist 1_2_yosys.v, which must be in the same folder.
# Options of a piece's own (_UNIT_FLAGS) are added to the Verilator command line.
# A test whose file list equals that of a test built earlier in the same run takes that build,
# because the manager tests differ only in their plusargs.
gls-unit-%:
	$(if $($*_STITCH),python3 $(ROOT)/syn/gls/stitch_units.py --piece $($*_FLIST) \
		--files $($*_UNIT_RTL) $(if $($*_UNIT_DROP),--drop $($*_UNIT_DROP)) \
		--out $(GLS_WORK)/$*/adapter)
	$(call pick_netlist,$*); \
	$(if $($*_STITCH_MODULE),python3 $(ROOT)/syn/gls/stitch_units.py --netlist $$netlist \
	  --module $($*_STITCH_MODULE) --files $($*_UNIT_RTL) --out $(GLS_WORK)/$*/adapter || exit 1;) \
	$(if $($*_RTL_STUBS),python3 $(ROOT)/syn/gls/stitch_units.py --netlist $$netlist \
	  --synthesis $$(dirname $$netlist)/1_2_yosys.v \
	  --top $(or $($*_TOP),$*) --rtl-parts $($*_RTL_STUBS) --part-params $($*_STUB_PARAMS) \
	  --files $(firstword $($*_UNIT_TESTS))/files.f --out $(GLS_WORK)/$*/stubs || exit 1; \
	  netlist="$(GLS_WORK)/$*/stubs/units.v $(GLS_WORK)/$*/stubs/parts.sv";) \
	built=""; \
	for test in $($*_UNIT_TESTS); do \
	  name=$$(basename $$test); build=$(GLS_WORK)/$*/$$name; mkdir -p $$build; \
	  sed -e 's|^-f $($*_UNIT_RTL)$$|$(strip $($*_UNIT_KEEP))|' \
	    -e 's|^$($*_UNIT_RTL)$$|$(strip $($*_UNIT_KEEP))|' \
	    $(if $($*_CHIP_RTL),-e 's|^-f $($*_CHIP_RTL)$$|$(strip $($*_CHIP_KEEP))|') \
	    $(ROOT)/$$test/files.f > $$build/files.f; \
	  sim=""; \
	  for other in $$built; do \
	    cmp -s $(GLS_WORK)/$*/$$other/files.f $$build/files.f && { sim=$(GLS_WORK)/$*/$$other/sim; \
	      echo "gls-unit-$*: $$name takes the build of $$other"; break; }; \
	  done; \
	  if test -z "$$sim"; then \
	    echo "gls-unit-$*: building $$name on $$netlist"; rm -f $$build/sim; \
	    (cd $(ROOT) && verilator $(GLS_VERILATOR_FLAGS) $($*_UNIT_FLAGS) $(if $($*_STITCH_MODULE),--hierarchical) \
	      --Mdir $$build -o sim -f $$build/files.f \
	      $(call gls_adapter,$*) $(if $($*_STITCH_MODULE),,$$netlist) $(GLS_UNIT_CELLS)) \
	      > $$build/build.log 2>&1 || \
	      { echo "gls-unit-$*: $$name FAILED to build"; tail -20 $$build/build.log; exit 1; }; \
	    sim=$$build/sim; built="$$built $$name"; \
	  fi; \
	  seeds=$$(sed 's/#.*//' $(ROOT)/$$test/seeds 2>/dev/null); test -n "$$(echo $$seeds)" || seeds=1; \
	  plusargs=$$(sed 's/#.*//' $(ROOT)/$$test/plusargs 2>/dev/null); \
	  for seed in $$seeds; do \
	    if $$sim +verilator+seed+$$seed +verilator+rand+reset+2 +seed=$$seed $$plusargs \
	         > $$build/seed_$$seed.log 2>&1 && grep -q 'TEST PASSED' $$build/seed_$$seed.log && \
	       ! grep -q 'TEST FAILED' $$build/seed_$$seed.log; then \
	      echo "gls-unit-$*: $$name seed $$seed passed"; else \
	      echo "gls-unit-$*: $$name seed $$seed FAILED"; tail -20 $$build/seed_$$seed.log; exit 1; fi; \
	  done; \
	done

# Run the chip tests of a piece on its netlist in place of its unit tests
gls-chip-%:
	@test -n "$($*_CHIP_TESTS)" || { echo "gls-chip-$*: FAILED, no chip tests for $*"; exit 1; }
	$(MAKE) --no-print-directory gls-unit-$* $*_UNIT_TESTS="$($*_CHIP_TESTS)"

# Top-level runs on unit netlists. Each unit of GLS_TOP_UNITS is taken from the netlist of the
# first synth-units group of GLS_TOP_GROUP that synthesizes it, or from GLS_TOP_NETLIST if that
# is given, and placed under the RTL top of the 4-lane chip testbench. Every other unit stays
# RTL. The register block cannot be taken, because the read testbench reads its zone bank by
# hierarchical name.
GLS_TOP_BUILD ?= crz_rdc4
GLS_TOP_GROUP ?= misc
GLS_TOP_UNITS ?= u_write_path
GLS_TOP_TEST := dv/top/wr_back_to_back_4
GLS_TOP_SEED ?= 1
GLS_TOP_WORK = $(GLS_WORK)/top-$(GLS_TOP_BUILD)-$(subst $(eval) ,-,$(strip $(GLS_TOP_GROUP)))
GLS_TOP_NETLIST ?=
unit_group = $(firstword $(foreach group,$(GLS_TOP_GROUP),$(if $(filter $(1),$(GROUP_$(group))),$(group))))
unit_netlist = $(or $(GLS_TOP_NETLIST),$(if $(call unit_group,$(1)),$(WORK)/$(GLS_TOP_BUILD)-$(call \
	unit_group,$(1))/results/asap7/$(GLS_TOP_BUILD)/base/1_2_yosys.v,none))
GLS_TOP_PARTS = $(sort $(foreach group,$(GLS_TOP_GROUP),$(GROUP_$(group)_PARTS)))
GLS_TOP_RUN_write := +bench=wr_back_to_back
GLS_TOP_RUN_read := +scenario=back_to_back +sectors=1
GLS_TOP_XSTART_UNITS ?= $(GLS_TOP_UNITS)
# Outputs of each unit that must be known once reset has ended: valids, readies, strobes, flags
# and status. A first or last flag counts as data, because it is read only with its valid. The
# timing loop has none of these outputs, so its codes are checked.
GLS_TOP_XSTART_u_write_path := wr_enable wr_nrz wr_precomp wr.tready status.valid \
	release_bank_valid status_lost
GLS_TOP_XSTART_u_frontend := fe.valid ta_flag acq_flag events
GLS_TOP_XSTART_u_loop_acq := est.start est.start_bank est.start_frozen est.sector_frozen est.fit \
	est.freq_load est.gain_load est.dd_ready est.dd_settled est.same_sector
GLS_TOP_XSTART_u_timing_loop := phase_code freq est.applied_code
GLS_TOP_XSTART_u_loop_error := err.update err.hold
GLS_TOP_XSTART_u_equalizer := eq.valid
GLS_TOP_XSTART_u_fdts := dec.valid
GLS_TOP_XSTART_u_format := acq.preamble acq.sync acq.sector_end frame.valid mgr.alloc_req \
	mgr.rec_valid release_bank_valid
GLS_TOP_XSTART_u_read_output := rd.tvalid status.valid desc.ready desc.free_valid
GLS_TOP_XSTART_u_sector_manager := fmt.alloc_ack fmt.alloc_ok replay.valid job.req_valid \
	job.stop job.stop_slots desc.valid retain.retained retain.busy retain.refused status_lost
GLS_TOP_XSTART_u_decoder := job.req_ready job.done_valid llr_rd.en hd.valid ext.valid
GLS_TOP_XSTART_u_detector := live.ready replay.ready live_llr.valid replay_llr.valid
# Optimization of the C++ of the chip build. -O0 compiles a large netlist in less time, and the
# two runs then take longer.
GLS_TOP_OPT ?= -O1
GLS_TOP_FLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-DECLFILENAME -MAKEFLAGS OPT_FAST=$(GLS_TOP_OPT) \
	-MAKEFLAGS OPT_GLOBAL=$(GLS_TOP_OPT)

.PHONY: gls-top

# Stitch the unit netlists under the RTL top, check that reset alone clears every unit of
# GLS_TOP_XSTART_UNITS in Icarus, build the chip testbench on the netlists, and run the
# back-to-back write bench and one sector written and read back. The stubbed parts of a group
# (GROUP_<group>_PARTS) are replaced by their RTL modules with the parameters of the build. Icarus
# cannot read those, so the reset check takes each part elaborated by Yosys instead.
gls-top:
	@$(foreach unit,$(GLS_TOP_UNITS),test -f $(call unit_netlist,$(unit)) || { echo "gls-top:" \
		"FAILED, no netlist for $(unit) ($(call unit_netlist,$(unit))), run make synth-units" \
		"BLOCK=$(GLS_TOP_BUILD) GROUPS=<group> first"; exit 1; };)
	rm -rf $(GLS_TOP_WORK)
	mkdir -p $(GLS_TOP_WORK)
	$(foreach part,$(GLS_TOP_PARTS),$(call gls_elab,*$(subst .,*,$(part)),$(GLS_TOP_WORK)/part-$(part).v) \
		|| { echo "gls-top: FAILED to elaborate $(part)"; exit 1; };)
	python3 $(ROOT)/syn/gls/stitch_units.py --top $(GLS_TOP_BUILD) \
		--units $(foreach unit,$(GLS_TOP_UNITS),$(unit)=$(call unit_netlist,$(unit))) \
		--files $(GLS_TOP_TEST)/files.f --out $(GLS_TOP_WORK) \
		$(if $(GLS_TOP_PARTS),--rtl-parts $(GLS_TOP_PARTS) \
		--part-params $($(GLS_TOP_BUILD)_ENGINE_PARAMS) \
		--part-models $(foreach part,$(GLS_TOP_PARTS),$(GLS_TOP_WORK)/part-$(part).v))
	@echo "gls-top: reset check of $(GLS_TOP_XSTART_UNITS) from unknown state in Icarus"
	python3 $(ROOT)/syn/gls/xstart_tb.py --netlist $(GLS_TOP_WORK)/units.v \
		--modules $(GLS_TOP_WORK)/modules.txt --out $(GLS_TOP_WORK)/xstart_tb.v \
		$(foreach unit,$(GLS_TOP_XSTART_UNITS),--unit $(unit) $(GLS_TOP_XSTART_$(unit)))
	iverilog -g2012 -gno-specify -o $(GLS_TOP_WORK)/xstart.vvp $(GLS_TOP_WORK)/xstart_tb.v \
		$(GLS_TOP_WORK)/units.v $(GLS_TOP_WORK)/parts.v $(GLS_CELLS) \
		$(wildcard $(ROOT)/rtl/ram/sim/*.sv)
	vvp -n $(GLS_TOP_WORK)/xstart.vvp | tee $(GLS_TOP_WORK)/xstart.log
	@echo "gls-top: building the chip testbench with $(GLS_TOP_UNITS) from the netlist"
	(cd $(ROOT) && /usr/bin/time -f "gls-top: build took %e s, largest process %M KiB" \
		verilator $(GLS_TOP_FLAGS) --Mdir $(GLS_TOP_WORK)/obj -o sim \
		-f $(GLS_TOP_WORK)/files.f $(GLS_UNIT_CELLS)) > $(GLS_TOP_WORK)/build.log 2>&1 || \
		{ echo "gls-top: FAILED to build"; tail -20 $(GLS_TOP_WORK)/build.log; exit 1; }
	@grep '^gls-top: build took' $(GLS_TOP_WORK)/build.log
	@failed=0; if grep -q '^GLS PASSED' $(GLS_TOP_WORK)/xstart.log; then \
	  echo "gls-top: reset check passed"; else echo "gls-top: reset check FAILED"; failed=1; fi; \
	for run in write read; do \
	  case $$run in write) args="$(GLS_TOP_RUN_write)";; read) args="$(GLS_TOP_RUN_read)";; esac; \
	  echo "gls-top: $$run run ($$args), seed $(GLS_TOP_SEED)"; start=$$(date +%s); \
	  (cd $(ROOT) && $(GLS_TOP_WORK)/obj/sim +verilator+seed+$(GLS_TOP_SEED) +verilator+rand+reset+2 \
	    +seed=$(GLS_TOP_SEED) $$args) > $(GLS_TOP_WORK)/$$run.log 2>&1; code=$$?; \
	  if [ $$code = 0 ] && grep -q 'TEST PASSED' $(GLS_TOP_WORK)/$$run.log && \
	     ! grep -q 'TEST FAILED' $(GLS_TOP_WORK)/$$run.log; then \
	    echo "gls-top: $$run run passed in $$(( $$(date +%s) - start )) s"; \
	  else echo "gls-top: $$run run FAILED"; tail -20 $(GLS_TOP_WORK)/$$run.log; failed=1; fi; \
	done; test $$failed = 0

# Check the top-level run itself without a synthesis run. The unit GLS_TOP_ELAB_UNIT is only
# elaborated and lowered to processes, with the module names and flattened ports that synthesis
# gives it, and gls-top runs on that netlist.
GLS_ELAB_WORK = $(GLS_WORK)/elab-$(GLS_TOP_BUILD)
GLS_TOP_ELAB_UNIT ?= u_write_path

# Elaborate the module of a unit or part of GLS_TOP_BUILD, named by a pattern below u_core, into
# a netlist of processes
gls_elab = ulimit -v 2000000; BUILD=$(GLS_TOP_BUILD) UNIT='$(1)' MACROS="$(ALL_MACROS)" \
	PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	SOURCES="$(shell python3 $(ROOT)/syn/flist.py $($(GLS_TOP_BUILD)_FLIST))" OUTPUT=$(2) \
	yosys -q -m slang -c $(ROOT)/syn/gls/elab_unit.tcl > $(2).log 2>&1

.PHONY: gls-top-elab

gls-top-elab:
	mkdir -p $(GLS_ELAB_WORK)
	@echo "gls-top-elab: elaborating $(GLS_TOP_ELAB_UNIT) of $(GLS_TOP_BUILD)"
	$(call gls_elab,$(GLS_TOP_ELAB_UNIT),$(GLS_ELAB_WORK)/units.v) || \
		{ echo "gls-top-elab: FAILED"; tail -5 $(GLS_ELAB_WORK)/units.v.log; exit 1; }
	$(MAKE) --no-print-directory gls-top GLS_TOP_UNITS=$(GLS_TOP_ELAB_UNIT) \
		GLS_TOP_NETLIST=$(GLS_ELAB_WORK)/units.v GLS_TOP_WORK=$(GLS_ELAB_WORK)/top
