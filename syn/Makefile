# Synthesis and layout through the OpenROAD flow scripts

ROOT := $(abspath ..)
WORK := $(ROOT)/build/orfs
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
export TMPDIR := /tmp

# Every macro shape that the RAM wrappers can pick
ALL_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 \
	fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeregfile_128x64 \
	fakeregfile_64x64 fakeregfile_32x46

# Full builds and layout blocks: name, file list and macros
SYNTH_BLOCKS := crz_rdc8 crz_rdc4
PNR_BLOCKS := crz_mod_encoder crz_mod_decoder crz_fdts_syn
crz_rdc8_FLIST := rtl/crz_rdc8.f
crz_rdc8_MACROS := $(ALL_MACROS)
crz_rdc4_FLIST := rtl/crz_rdc4.f
crz_rdc4_MACROS := $(ALL_MACROS)
crz_mod_encoder_FLIST := rtl/crz_pkgif.f rtl/modcode/modcode.f
crz_mod_decoder_FLIST := rtl/crz_pkgif.f rtl/modcode/modcode.f
crz_fdts_syn_FLIST := syn/wrappers/crz_fdts_syn.f

.PHONY: synth pnr $(addprefix synth-,$(SYNTH_BLOCKS)) $(addprefix pnr-,$(PNR_BLOCKS))

flow = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(WORK)/$(1) \
	BLOCK=$(1) BLOCK_FLIST="$($(1)_FLIST)" MACROS="$($(1)_MACROS)" NUM_CORES=$(NUM_CORES)

# Synthesize each build at full size and time it before placement, unit by unit
synth: $(addprefix synth-,$(SYNTH_BLOCKS))

$(addprefix synth-,$(SYNTH_BLOCKS)): synth-%:
	$(call flow,$*) synth
	$(call flow,$*) run RUN_SCRIPT=$(ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=unit_report \
		REPORT_KIND=units REPORT_ODB=1_synth.odb REPORT_SDC=1_synth.sdc
	grep '^unit_report' $(WORK)/$*/logs/asap7/$*/base/unit_report.log

pnr: $(addprefix pnr-,$(PNR_BLOCKS))

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	$(call flow,$*) finish
	$(call flow,$*) run RUN_SCRIPT=$(ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=report \
		REPORT_KIND=corners REPORT_ODB=6_final.odb REPORT_SDC=6_final.sdc
	python3 $(ROOT)/syn/check_pnr.py $(WORK)/$*
