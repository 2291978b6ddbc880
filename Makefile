# Bourges-VRC build, lint, test and sign-off targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:

TOP := bvr_top
FILELIST := rtl/bvr.f
BUILD := build
export TMPDIR := /tmp

# Shipped builds and their top-level parameters
BUILDS := default no_phase_mgmt no_telemetry_avg stripped
PARAMS_default :=
PARAMS_no_phase_mgmt := PHASE_MGMT=0
PARAMS_no_telemetry_avg := TELEMETRY_AVG=0
PARAMS_stripped := PHASE_MGMT=0 TELEMETRY_AVG=0

# Test and mutant parallelism, empty means the runner's own default
JOBS ?=
JOBS_ARG := $(if $(JOBS),-j $(JOBS))

.PHONY: ci lint elab test mutants synth clean

# Every CI target runs even after an earlier one fails, so one run reports all of them
ci:
	@status=0; \
	for target in lint test elab mutants; do \
	  $(MAKE) --no-print-directory $$target || { echo "make $$target FAILED"; status=1; }; \
	done; \
	exit $$status

# Lint
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "== verilator lint, build $*"
	verilator --lint-only -Wall -Irtl -f $(FILELIST) --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) $(wildcard rtl/bvr.vlt)

lint-slang-%:
	@echo "== slang lint, build $*"
	slang -Werror -Irtl -f $(FILELIST) --top $(TOP) $(addprefix -G ,$(PARAMS_$*))

# Elaboration checks
ELAB_SCRIPT = read_slang -D SYNTHESIS -Irtl -f $(FILELIST) --top $(TOP) $(addprefix -G ,$(PARAMS_$*)); \
  hierarchy -check -top $(TOP); \
  proc; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr t:$$_DLATCH* t:$$_SR_*; \
  check -assert; \
  opt_clean; \
  write_json $(BUILD)/elab/$*.json

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "== yosys elaboration, build $*"
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p '$(ELAB_SCRIPT)'
	python3 syn/check_undriven.py $(BUILD)/elab/$*.json
	@echo "elaboration of build $* clean"

# Simulation
test:
	python3 dv/run_tests.py $(JOBS_ARG)

mutants:
	python3 dv/mutants/run.py $(JOBS_ARG)

# Synthesis and timing at the slow corner, outside CI
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/syn
SYN_RESULTS = $(BUILD)/syn/results/asap7/$(TOP)/base

synth:
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS) synth
	LIB_FILES="$$($(MAKE) --no-print-directory -s $(FLOW_ARGS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	NETLIST=$(SYN_RESULTS)/1_2_yosys.v SDC_FILE=syn/constraint.sdc TOP=$(TOP) \
	  sta -no_splash -exit syn/synth_timing.tcl 2>&1 | tee $(BUILD)/syn/synth_timing.rpt

clean:
	rm -rf $(BUILD)
