# Cierzo-RDC build and check targets

SHELL := /bin/bash
BUILDS := 8 4
BUILD_DIR := build
SIM_MODELS := rtl/ram/sim_models.f
export TMPDIR := /tmp

.PHONY: all ci lint test elab formal mutants coverage synth pnr gls clean acq acq_model \
	acq_steps acq_swing acq_swing_model acq_phase acq_k_run gain_settle accuracy slips sync_rate \
	acq_defect acq_defect_model acq_defect_compare acq_gain_phase acq_corner_points
CI_TARGETS := lint test coverage elab formal mutants

all: lint test elab

# Split the CPU time of make ci by target, from the bash times of the targets and the test
# runner's line. A target without a time is named and left out of the split.
CI_CPU_AWK := $$1 == "tests:" { for (i = 2; i < NF; i++) { if ($$i == "builds") builds = $$(i + 1); \
	  if ($$i == "seeds") seeds = $$(i + 1) }; next } \
	NF == 3 && $$2 ~ /^[0-9.]+$$/ && $$3 ~ /^[0-9.]+$$/ { cpu[$$1] = $$2 + $$3; user += $$2; sys += $$3; \
	  list = list sprintf(", %s %.0f s", $$1, $$2 + $$3); next } \
	{ missing = missing " " $$1 } \
	END { print "cpu:" substr(list, 2); \
	  printf "cpu: %.0f s in %s (%.0f s user, %.0f s system)\n", user + sys, \
	    missing == "" ? "all" : "the targets measured", user, sys; \
	  if (missing != "" || builds == "" || seeds == "") \
	    print "cpu: no split by target, not measured:" missing (builds == "" ? " test runner line" : ""); \
	  else printf "cpu: test builds %.0f s, seeds %.0f s, planted faults %.0f s, other targets %.0f s\n", \
	    builds, seeds, cpu["mutants"], user + sys - builds - seeds - cpu["mutants"] }

# Run every CI target and add up the counts. Elaboration and proofs are single-threaded, so they
# run beside the simulation targets. Each target runs under the bash time keyword, which gives
# the user and system time of all the processes that it waits for.
ci:
	@TIMEFORMAT='%U %S'; \
	{ time $(MAKE) --no-print-directory elab > $(BUILD_DIR)/ci_elab.log 2>&1; } \
	  2> $(BUILD_DIR)/ci_elab.cpu & elab_pid=$$!; \
	{ time $(MAKE) --no-print-directory formal > $(BUILD_DIR)/ci_formal.log 2>&1; } \
	  2> $(BUILD_DIR)/ci_formal.cpu & formal_pid=$$!; \
	for t in lint test coverage mutants; do \
	  echo "== make $$t"; \
	  { time $(MAKE) --no-print-directory $$t 2>&1 | tee $(BUILD_DIR)/ci_$$t.log; } \
	    2> $(BUILD_DIR)/ci_$$t.cpu; \
	done; \
	wait $$elab_pid; wait $$formal_pid; \
	echo "== make elab"; cat $(BUILD_DIR)/ci_elab.log; \
	echo "== make formal"; cat $(BUILD_DIR)/ci_formal.log; \
	{ for t in $(CI_TARGETS); do echo "$$t $$(tail -n 1 $(BUILD_DIR)/ci_$$t.cpu 2> /dev/null)"; done; \
	  grep -E '^tests: .* builds [0-9]+ CPU s' $(BUILD_DIR)/ci_test.log | tail -n 1; } \
	  | awk '$(CI_CPU_AWK)'; \
	pass=0; fail=0; \
	for t in $(CI_TARGETS); do \
	  line=$$(grep -E '[0-9]+ passed, [0-9]+ failed' $(BUILD_DIR)/ci_$$t.log | tail -n 1); \
	  if [ -z "$$line" ]; then fail=$$((fail+1)); echo "$$t: no summary line"; continue; fi; \
	  p=$$(echo "$$line" | grep -oE '[0-9]+ passed' | grep -oE '[0-9]+'); \
	  f=$$(echo "$$line" | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+'); \
	  pass=$$((pass+p)); fail=$$((fail+f)); \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Lint every shipped build with Verilator and slang
lint:
	@pass=0; fail=0; \
	for b in $(BUILDS); do \
	  echo "lint: verilator crz_rdc$$b"; \
	  if verilator --lint-only -Wall rtl/lint.vlt -f $(SIM_MODELS) -f rtl/crz_rdc$$b.f \
	       --top-module crz_rdc$$b > $(BUILD_DIR)/lint_verilator_$$b.log 2>&1; then \
	    pass=$$((pass+1)); else fail=$$((fail+1)); grep -E '^%(Warning|Error)' $(BUILD_DIR)/lint_verilator_$$b.log | head -40; fi; \
	  echo "lint: slang crz_rdc$$b"; \
	  if slang --top crz_rdc$$b -f $(SIM_MODELS) -f rtl/crz_rdc$$b.f \
	       > $(BUILD_DIR)/lint_slang_$$b.log 2>&1; then \
	    pass=$$((pass+1)); else fail=$$((fail+1)); grep -E 'error|warning' $(BUILD_DIR)/lint_slang_$$b.log | head -40; fi; \
	done; \
	echo "lint: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Generated-file and code-table checks, then the self-checking simulation tests
SCRIPT_CHECKS := "dv/bin/check_generated.sh" "python3 dv/scripts/ldpc_check.py" \
	"python3 dv/scripts/sync_distance.py" \
	"python3 dv/bin/check_runner.py"
TOP_BUILDS ?= 2

# Jobs at a time for make test and make mutants, one per usable core when empty. TEST_ARGS and
# MUTANTS_ARGS take further runner options, such as --record-costs.
JOBS ?=
TEST_ARGS ?=
MUTANTS_ARGS ?=

test:
	@pass=0; fail=0; \
	for c in $(SCRIPT_CHECKS); do \
	  echo "check: $$c"; \
	  if $$c > $(BUILD_DIR)/check.log 2>&1; then pass=$$((pass+1)); else fail=$$((fail+1)); tail -5 $(BUILD_DIR)/check.log; fi; \
	done; \
	python3 dv/bin/run_tests.py --top-builds $(TOP_BUILDS) $(if $(JOBS),--jobs $(JOBS)) $(COVERAGE_ARGS) $(TEST_ARGS) | tee $(BUILD_DIR)/test.log; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD_DIR)/test.log | tail -n 1); \
	if [ -z "$$line" ]; then fail=$$((fail+1)); else \
	  pass=$$((pass+$$(echo $$line | cut -d' ' -f1))); fail=$$((fail+$$(echo $$line | cut -d' ' -f3))); fi; \
	echo "test: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Elaborate every build in Yosys and reject latches, loops and bad drivers
elab:
	@pass=0; fail=0; \
	for b in $(BUILDS); do \
	  echo "elab: yosys crz_rdc$$b"; \
	  if yosys -q -l $(BUILD_DIR)/elab_$$b.log -p "read_slang -D SYNTHESIS --top crz_rdc$$b \
	       -f $(SIM_MODELS) -f rtl/crz_rdc$$b.f; hierarchy -check -top crz_rdc$$b; proc; \
	       flatten; opt_clean; check -assert; \
	       select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	       > /dev/null 2>&1; then \
	    pass=$$((pass+1)); else fail=$$((fail+1)); grep -iE 'error|warning|problem' $(BUILD_DIR)/elab_$$b.log | head -40; fi; \
	done; \
	echo "elab: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# SymbiYosys proofs. A proof whose solver is missing fails even when it is listed, because a
# listed failure must still have run.
formal:
	@pass=0; fail=0; known=0; \
	for f in dv/formal/*/*.sby; do \
	  d=$$(dirname $$f); n=$$(basename $$f .sby); \
	  echo "formal: $$n $$( [ -f $$d/tasks ] && grep -v '^#' $$d/tasks | tr '\n' ' ' )"; \
	  tasks=$$( [ -f $$d/tasks ] && grep -v '^#' $$d/tasks | tr '\n' ' ' ); \
	  missing=$$(for s in sby $$(dv/formal/solvers.sh $$f); do command -v $$s > /dev/null || echo $$s; done); \
	  if [ -n "$$missing" ]; then \
	    fail=$$((fail+1)); echo "formal: $$n FAILED, not installed:" $$missing; \
	  elif (cd $$d && timeout 900 sby -f $$n.sby $$tasks > $(abspath $(BUILD_DIR))/formal_$$n.log 2>&1); then \
	    pass=$$((pass+1)); \
	  elif grep -qx "$$d" dv/known_failures.txt 2>/dev/null; then \
	    known=$$((known+1)); echo "formal: $$n KNOWN-FAIL (listed in dv/known_failures.txt)"; \
	  else fail=$$((fail+1)); echo "formal: $$n FAILED"; fi; \
	done; \
	echo "formal: $$known known failures listed in dv/known_failures.txt"; \
	echo "formal: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Coverage of the data that make test leaves: lines, branches, cover points and one data file per
# seed. Every top-level test of a lane count runs on one shared binary, so all of them build with
# coverage, and the 4-lane-only logic is counted too.
COVERAGE_TESTS ?= ^dv/unit/|^dv/top/
COVERAGE_ARGS := --coverage --coverage-tests '$(COVERAGE_TESTS)'

coverage:
	@python3 dv/coverage/report.py --tests '$(COVERAGE_TESTS)'

# Planted one-line faults, each against its named test. The copies build like make test, so
# their unchanged objects come from ccache.
mutants:
	@python3 dv/mutants/run_mutants.py --coverage-tests='$(COVERAGE_TESTS)' $(if $(JOBS),--jobs=$(JOBS)) $(MUTANTS_ARGS)

# Detector BER sweep of the fixed-point chain against the floating-point model, outside CI
ACCURACY_ARGS ?=

accuracy:
	@dv/accuracy/run_accuracy.sh $(ACCURACY_ARGS)

# Acquisition sweep at the reference SNR, one build after the other to bound memory
ACQ_ARGS ?=

acq:
	@python3 dv/bin/run_acq.py $(ACQ_ARGS)

# The same sweep on the C read model alone, in seconds and outside CI
acq_model:
	@python3 dv/bin/run_acq.py --model $(ACQ_ARGS)

# Gain lock after a step in gain error between two sectors, on the C read model
acq_steps:
	@python3 dv/bin/run_acq.py --model --sweep steps $(ACQ_ARGS)

# Sectors alternating +6 and -6 dB on the ideal PR4 channel and the loaded Lorentzian, on the
# design and on the C read model
acq_swing:
	@python3 dv/bin/run_acq.py --sweep swing $(ACQ_ARGS)

acq_swing_model:
	@python3 dv/bin/run_acq.py --model --sweep swing $(ACQ_ARGS)

# Sectors at +6 and -6 dB with the first gate sample at fixed sampling phases, on the C read model
acq_gain_phase:
	@python3 dv/bin/run_acq.py --model --sweep gain_phase $(ACQ_ARGS)

# Narrow Lorentzian sectors at -6 dB started near half a bit, on the design in both builds.
# CORNER_SEEDS takes numbers and ranges.
CORNER_SEEDS ?= 1-20

acq_corner_points:
	@python3 dv/bin/run_acq.py --sweep corner_points --seeds $(CORNER_SEEDS) $(ACQ_ARGS)

# Jitter over the longest k run of the modulation code, on the C read model
acq_k_run:
	@python3 dv/bin/run_acq.py --k-run $(ACQ_ARGS)

# Gain code over back-to-back sectors against its zero-forcing level, on the C read model
gain_settle:
	@python3 dv/bin/run_acq.py --gain-settle $(ACQ_ARGS)

# 128-bit dropouts and asperities starting on any preamble bit, the gate 0 to 32 bits early, on
# the design (make acq_defect) or on the C read model (make acq_defect_model). Add
# ACQ_DEFECT_ARGS="--stride 7" for a sample of the grid (an odd stride, so both offsets are
# read) and "--jobs 2" to share each seed out over two runs. "--channels" picks the channels:
# reference (the default), pr4, lorentzian, narrow, or all.
ACQ_DEFECT_ARGS ?=

acq_defect:
	@python3 dv/bin/run_acq.py --defect $(ACQ_DEFECT_ARGS)

acq_defect_model:
	@python3 dv/bin/run_acq.py --defect --model $(ACQ_DEFECT_ARGS)

# Check the last acq_defect run against its lockstep model, beside the acq_defect_model figures
acq_defect_compare:
	@python3 dv/bin/run_acq.py --defect --compare $(ACQ_DEFECT_ARGS)

# Estimator error against the sampling phase on the C models, noise-free and at 23 dB
ACQ_PHASE_ARGS ?=

acq_phase:
	@python3 dv/bin/run_acq.py --phase $(ACQ_PHASE_ARGS)

# Cycle slips of the closed loops on the read model at 0 and +-1000 ppm, outside CI
SLIPS_ARGS ?=

slips:
	@python3 dv/bin/run_slips.py $(SLIPS_ARGS)

# Sectors lost to framing with the loops closed at 23 and 24 dB, on the read model, outside CI
SYNC_RATE_ARGS ?=

sync_rate:
	@python3 dv/bin/run_sync_rate.py $(SYNC_RATE_ARGS)

# Synthesis of the full design, and layout and gate-level runs of the layout pieces
synth:
	@$(MAKE) -C syn synth

pnr:
	@$(MAKE) -C syn pnr

pnr-%:
	@$(MAKE) -C syn $@

gls:
	@$(MAKE) -C syn gls

gls-%:
	@$(MAKE) -C syn $@

clean:
	rm -rf $(BUILD_DIR)

$(shell mkdir -p $(BUILD_DIR))
