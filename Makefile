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

.PHONY: ci lint elab formal test mutants test-mutants coverage synth synth-units clean false-triggers

# Every CI target runs even after an earlier one fails, so one run reports all of them.
# Lint and elaboration take one core each and run beside the simulations, and
# their logs are printed after them. Coverage reads the data files that the
# tests of test-mutants wrote.
ci:
	@mkdir -p $(BUILD); \
	$(MAKE) --no-print-directory lint > $(BUILD)/lint.log 2>&1 & lint=$$!; \
	$(MAKE) --no-print-directory elab > $(BUILD)/elab.log 2>&1 & elab=$$!; \
	$(MAKE) --no-print-directory formal > $(BUILD)/formal.log 2>&1 & formal=$$!; \
	status=0; \
	$(MAKE) --no-print-directory test-mutants || { echo "make test-mutants FAILED"; status=1; }; \
	$(MAKE) --no-print-directory coverage || { echo "make coverage FAILED"; status=1; }; \
	lint_status=0; wait $$lint || lint_status=$$?; \
	elab_status=0; wait $$elab || elab_status=$$?; \
	formal_status=0; wait $$formal || formal_status=$$?; \
	cat $(BUILD)/lint.log $(BUILD)/elab.log $(BUILD)/formal.log; \
	if [ $$lint_status -ne 0 ]; then echo "make lint FAILED"; status=1; fi; \
	if [ $$elab_status -ne 0 ]; then echo "make elab FAILED"; status=1; fi; \
	if [ $$formal_status -ne 0 ]; then echo "make formal FAILED"; status=1; fi; \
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

# Formal proofs
# Each entry is a harness in dv/formal, or harness.task for one task of its .sby file.
FORMAL_PROOFS := i2c_filter i2c_target regfile dpwm_channel.pulse dpwm_channel.cycle \
  fast_seq phase_mgr compensator step_detector.sum step_detector.range
FORMAL_JOBS ?= 2

formal:
	@rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || status=1; \
	for proof in $(FORMAL_PROOFS); do \
	  grep -h "summary: Elapsed clock time\|DONE" $(BUILD)/formal/$$proof.log | sed "s/^/$$proof: /"; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal proofs FAILED"; else echo "formal proofs passed"; fi; \
	exit $$status

formal-%:
	@echo "== sby $*"
	@sby -f -d $(BUILD)/formal/$* dv/formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	  > $(BUILD)/formal/$*.log 2>&1 || { tail -n 30 $(BUILD)/formal/$*.log; echo "proof $* FAILED"; exit 1; }
	@grep -q "DONE (PASS" $(BUILD)/formal/$*.log || { echo "proof $* did not pass"; exit 1; }

# Simulation
test:
	python3 dv/run_tests.py $(JOBS_ARG)

mutants:
	python3 dv/mutants/run.py $(JOBS_ARG)

# Every test and every mutant from one queue, the tests serving as the baselines
test-mutants:
	python3 dv/mutants/run.py --with-tests $(JOBS_ARG)

# Merged line, branch and cover-point figures of the last test run
coverage:
	python3 dv/coverage/report.py

# Full false-trigger count of target 4, outside CI
# The CI tests build the testbench and run a short count first. Then every
# entry of FALSE_TRIGGER_PHASES (a phase count, repeated for more runs) runs
# its own share of the samples on its own seed, and the shares are added up.
FALSE_TRIGGER_PHASES ?= 1 4 8
FALSE_TRIGGER_SAMPLES ?= 1000000
FALSE_TRIGGER_DIR := $(BUILD)/false_triggers

false-triggers:
	python3 dv/run_tests.py 'top/false_trigger_' $(JOBS_ARG)
	@rm -rf $(FALSE_TRIGGER_DIR) && mkdir -p $(FALSE_TRIGGER_DIR)
	@status=0; \
	printf '%s\n' $(FALSE_TRIGGER_PHASES) | awk '{ print NR, $$1 }' | \
	  xargs -P $(if $(JOBS),$(JOBS),3) -L 1 sh -c ' \
	    out=$(FALSE_TRIGGER_DIR)/run_$$0; mkdir -p $$out && \
	    $(BUILD)/tests/top/default/sim +verilator+rand+reset+2 +verilator+seed+$$0$$1 +TEST=false_trigger \
	      +PHASES=$$1 +SAMPLES=$(FALSE_TRIGGER_SAMPLES) +SEED=$$0$$1 +OUTDIR=$$out \
	      +verilator+coverage+file+$$out/coverage.dat \
	      > $$out/test.log 2>&1' || status=1; \
	for log in $(FALSE_TRIGGER_DIR)/run_*/test.log; do \
	  grep -q '^TEST PASSED' $$log || status=1; \
	  grep 'false triggers in' $$log || status=1; \
	done; \
	cat $(FALSE_TRIGGER_DIR)/run_*/false_trigger.txt | awk ' \
	  $$1 == "samples" { samples += $$2 } \
	  $$1 == "false_triggers" { events += $$2 } \
	  END { \
	    printf "total: %d false triggers in %d armed samples\n", events, samples; \
	    if (samples > 0 && events == 0) \
	      printf "rate below %.2f per million samples at 95 %% confidence\n", 2.996e6 / samples; \
	    exit (samples == 0 || events > 0) }' || status=1; \
	exit $$status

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

# Cells per unit, from the same synthesis with every module kept as its own hierarchy
UNIT_FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/syn_units SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0

synth-units:
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(UNIT_FLOW_ARGS) synth
	python3 syn/unit_cells.py $(BUILD)/syn_units/reports/asap7/$(TOP)/base/synth_stat.txt

# Place and route of the whole block, outside CI
# The work folder is emptied first, so the report never reads layout files of an earlier run.
# The flow's own Makefile is not safe under -j or -k (it names some result files
# that no rule makes), so it gets an empty MAKEFLAGS and runs serially.
PNR_CORES ?= 4
PNR_BUILD := $(BUILD)/pnr
PNR_FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(PNR_BUILD) NUM_CORES=$(PNR_CORES)
# The flow is called through PNR_FLOW, because make -n runs every recipe line that names $(MAKE)
# itself, and the empty MAKEFLAGS would then start a real layout.
PNR_FLOW = MAKEFLAGS= nice $(MAKE) $(PNR_FLOW_ARGS)
FLOW_PRINT = $(MAKE) --no-print-directory -s -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk print-$(1) | sed -n 's/^$(1): //p'

.PHONY: pnr

pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_BUILD)
	@mkdir -p $(PNR_BUILD)
	$(PNR_FLOW) > $(PNR_BUILD)/flow.log 2>&1 || { \
	  tail -n 40 $(PNR_BUILD)/flow.log; echo "flow failed, see $(PNR_BUILD)/flow.log"; \
	  echo "pnr FAILED"; exit 1; }
	WC_LIB_FILES="$$($(call FLOW_PRINT,WC_LIB_FILES))" \
	BC_LIB_FILES="$$($(call FLOW_PRINT,BC_LIB_FILES))" \
	  python3 syn/pnr_report.py $(PNR_BUILD) $(TOP) 2>&1 | tee $(PNR_BUILD)/pnr.rpt

# Gate-level checks of the synthesized netlist, outside CI
# reset_x runs in Icarus with the ASAP7 cell models of the installed flow,
# whose UDP flip-flops start at X. soft_start_step runs in Verilator with
# two-state models that Yosys writes from the Liberty files the netlist was
# mapped with. Both models are made or read at run time and never committed.
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST := $(SYN_RESULTS)/1_2_yosys.v
GATE_X_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATE_TB := rtl/bvr_pkg.sv dv/top/bvr_tb_plant.sv dv/top/bvr_tb_adc.sv dv/top/bvr_tb_isense.sv \
  dv/top/bvr_tb_pwm_monitor.sv dv/common/bvr_tb_i2c_ctrl.sv dv/gate/tb_gate.sv
GATE_SEED ?= 1
GATE_JOBS ?= 2
GATE_TIME = TIMEFORMAT="$(1): %0U s user, %0S s system, %0R s wall"; time

.PHONY: gate gate-reset_x gate-soft_start_step

gate: gate-reset_x gate-soft_start_step

$(GATE_NETLIST): $(shell grep -E '^[^+#].*\.sv$$' $(FILELIST)) syn/config.mk syn/constraint.sdc
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS) synth

$(GATE_BUILD)/cells.v: dv/gate/cell_models.sh $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)
	libs="$$($(MAKE) --no-print-directory -s $(FLOW_ARGS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	  $(call GATE_TIME,cell models) dv/gate/cell_models.sh $@ $(GATE_NETLIST) $(TOP) $$libs

# The model is compiled at -O0, which takes a sixth of the CPU time of -Os
# and costs only a few seconds in the run.
$(GATE_BUILD)/verilator/Vtb_gate: $(GATE_TB) $(GATE_BUILD)/cells.v $(GATE_NETLIST)
	@rm -rf $(GATE_BUILD)/verilator && mkdir -p $(GATE_BUILD)/verilator
	$(call GATE_TIME,verilator build) verilator --cc --exe --main --timing --build -j $(GATE_JOBS) \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl -MAKEFLAGS OPT_FAST=-O0 --Mdir $(GATE_BUILD)/verilator \
	  --top-module tb_gate $(GATE_TB) $(GATE_BUILD)/cells.v $(GATE_NETLIST) \
	  > $(GATE_BUILD)/verilator.log 2>&1 || { tail -n 30 $(GATE_BUILD)/verilator.log; exit 1; }

$(GATE_BUILD)/icarus/sim: dv/gate/tb_gate_x.sv $(GATE_NETLIST)
	@test -n "$(GATE_X_CELLS)" || { echo "no ASAP7 cell models under $$FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_BUILD)/icarus
	$(call GATE_TIME,icarus build) iverilog -g2012 -s tb_gate_x -o $@ dv/gate/tb_gate_x.sv \
	  $(GATE_NETLIST) $(GATE_X_CELLS) > $(GATE_BUILD)/icarus.log 2>&1 \
	  || { cat $(GATE_BUILD)/icarus.log; exit 1; }

# A run error of vvp does not stop the simulation, so the log is searched for one.
gate-reset_x: $(GATE_BUILD)/icarus/sim
	@mkdir -p $(GATE_BUILD)/reset_x
	$(call GATE_TIME,reset_x) vvp -n $< 2>&1 | tee $(GATE_BUILD)/reset_x/test.log
	@! grep -qi 'error' $(GATE_BUILD)/reset_x/test.log
	@test "$$(grep -E '^TEST (PASSED|FAILED)' $(GATE_BUILD)/reset_x/test.log | tail -n 1)" = "TEST PASSED"

# Every netlist flop starts from a random value of seed GATE_SEED.
gate-soft_start_step: $(GATE_BUILD)/verilator/Vtb_gate
	@mkdir -p $(GATE_BUILD)/soft_start_step
	$(call GATE_TIME,soft_start_step) $< +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) \
	  +TEST=soft_start_step 2>&1 | tee $(GATE_BUILD)/soft_start_step/test.log
	@test "$$(grep -E '^TEST (PASSED|FAILED)' $(GATE_BUILD)/soft_start_step/test.log | tail -n 1)" = "TEST PASSED"

clean:
	rm -rf $(BUILD)
