# Synthesis and layout through the OpenROAD flow scripts

ROOT := $(abspath ..)
WORK := $(ROOT)/build/orfs
FLOW_HOME ?= /opt/orfs/flow
export TMPDIR := /tmp

# Layout blocks: name, file list and macros
PNR_BLOCKS := crz_mod_encoder crz_mod_decoder crz_fdts_syn
crz_mod_encoder_FLIST := rtl/crz_pkgif.f rtl/modcode/modcode.f
crz_mod_decoder_FLIST := rtl/crz_pkgif.f rtl/modcode/modcode.f
crz_fdts_syn_FLIST := syn/wrappers/crz_fdts_syn.f
crz_rdc8_FLIST := rtl/crz_rdc8.f
crz_rdc8_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39

.PHONY: synth pnr $(addprefix pnr-,$(PNR_BLOCKS))

flow = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(WORK)/$(1) \
	BLOCK=$(1) BLOCK_FLIST="$($(1)_FLIST)" MACROS="$($(1)_MACROS)"

synth:
	$(call flow,crz_rdc8) synth
	$(call flow,crz_rdc8) do-floorplan

pnr: $(addprefix pnr-,$(PNR_BLOCKS))

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	$(call flow,$*) finish
	$(call flow,$*) run RUN_SCRIPT=$(ROOT)/syn/corner_slack.tcl RUN_LOG_NAME_STEM=corner_slack
	python3 $(ROOT)/syn/check_pnr.py $(WORK)/$*
