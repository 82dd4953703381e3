# Cayuga-ACL build targets

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

TOP := cay_acl
RTL_LIST := rtl/cay_acl.f
RTL_LIST_MIN := rtl/cay_acl_min.f
WAIVERS := rtl/lint_waivers.vlt
MACRO_MODELS := $(sort $(wildcard dv/macros/*.sv))
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
NPROC := $(shell nproc)
BUILD := build

FLOW_HOME ?= /opt/orfs/flow
SYNTH_DIR := $(BUILD)/synth
SYNTH_RESULTS := $(SYNTH_DIR)/results/asap7/$(TOP)/base
ORFS := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(TOP) WORK_HOME=$(CURDIR)/$(SYNTH_DIR) \
	NUM_CORES=$(NPROC)

# File lists and defines of each build
BUILD_ARGS_default := -F $(RTL_LIST)
BUILD_ARGS_min := -F $(RTL_LIST_MIN)
BUILD_ARGS_macros := -F $(RTL_LIST) +define+CAY_USE_MACROS $(MACRO_MODELS)
LINT_BUILDS := default min macros
ELAB_BUILDS := default min

.PHONY: help lint elab test coverage model formal mutants synth synth-unit clean

help:
	@echo "make lint    Verilator -Wall and slang on every build of $(TOP)"
	@echo "make elab    Yosys elaboration with latch, loop and driver checks"
	@echo "make test    simulation tests of dv/tests/list.txt, TEST_ARGS passed to dv/run_tests.py"
	@echo "make coverage line, branch and cover point coverage of the top-level tests"
	@echo "make model   protocol models (outside CI)"
	@echo "make formal  SymbiYosys proofs of dv/formal"
	@echo "make mutants one-line RTL faults of dv/mutants/mutants.tsv against their tests or eqy"
	@echo "make synth   ORFS synthesis on ASAP7 and timing at the slow corner"
	@echo "make synth-unit UNIT=<module> [UNIT_PARAMS=...]  the same for one unit"

lint: $(addprefix lint-,$(LINT_BUILDS))
	@echo "lint passed"

lint-%:
	@echo "== lint $*"
	verilator --lint-only -Wall $(WAIVERS) $(BUILD_ARGS_$*) --top-module $(TOP)
	slang -q -Werror $(BUILD_ARGS_$*) --top $(TOP)

# Read the macros as black boxes, so that every wrapper is elaborated as
# synthesis sees it and no memory is left to infer. read_slang ties a variable
# that is never assigned to x, so slang itself looks for those first.
ELAB_SCRIPT = read_slang -D SYNTHESIS -D CAY_USE_MACROS --keep-hierarchy \
	$(BUILD_ARGS_$(1)) $(MACRO_MODELS) $(addprefix --blackboxed-module ,$(MACRO_NAMES)) \
	--top $(TOP); \
	hierarchy -check -top $(TOP); \
	proc; \
	tee -q -o $(BUILD)/elab/$(1)_latches.txt select -list t:$$dlatch t:$$adlatch t:$$dlatchsr %u %u; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr %u %u cay_clock_gate*/* %d; \
	flatten; \
	check -assert; \
	tee -q -o $(BUILD)/elab/$(1)_stat.txt stat

elab: $(addprefix elab-,$(ELAB_BUILDS))
	@echo "elab passed"

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "== elab $*"
	slang -q -Wunassigned-variable -Werror -DSYNTHESIS -DCAY_USE_MACROS $(BUILD_ARGS_$*) \
	  $(MACRO_MODELS) --top $(TOP)
	yosys -q -l $(BUILD)/elab/$*.log -p '$(call ELAB_SCRIPT,$*)' > /dev/null || \
	  { grep -iE "error|warning|problem" $(BUILD)/elab/$*.log | tail -30; \
	    echo "elab $* failed, log $(BUILD)/elab/$*.log"; exit 1; }
	@echo "latches: $$(grep -c / $(BUILD)/elab/$*_latches.txt || true), all in cay_clock_gate"

test:
	python3 dv/run_tests.py $(TEST_ARGS)

coverage:
	python3 dv/coverage/run_coverage.py $(COVERAGE_ARGS)

model:
	bash dv/model/run_model.sh

formal:
	bash dv/formal/run_formal.sh

mutants:
	python3 dv/mutants/run.py $(MUTANT_ARGS) $(MUTANT_UNITS)

synth:
	@test -f $(FLOW_HOME)/Makefile || { echo "ORFS not found in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@echo "== synth: ORFS yosys on ASAP7, work in $(SYNTH_DIR)"
	TMPDIR=/tmp $(ORFS) $(CURDIR)/$(SYNTH_RESULTS)/1_2_yosys.v
	@echo "== timing: OpenSTA on the synthesized netlist at the slow corner"
	TMPDIR=/tmp CAY_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v CAY_TOP=$(TOP) \
	  CAY_LIBS="$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  sta -no_init -no_splash -exit syn/timing.tcl 2>&1 | tee $(SYNTH_DIR)/timing.log

# One unit at full size, for timing while the whole block is too slow to
# synthesize (for example: make synth-unit UNIT=cay_trie_stage UNIT_PARAMS="Stage 1")
UNIT ?= cay_tcam_bank
UNIT_PARAMS ?=
UNIT_DIR := $(BUILD)/synth_$(UNIT)

synth-unit:
	@mkdir -p $(UNIT_DIR)
	@echo "== synth-unit: $(UNIT) $(UNIT_PARAMS), work in $(UNIT_DIR)"
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(UNIT_DIR) NUM_CORES=$(NPROC) \
	  DESIGN_NAME=$(UNIT) VERILOG_TOP_PARAMS="$(UNIT_PARAMS)" \
	  VERILOG_FILES="$(CURDIR)/rtl/cay_acl_pkg.sv $(CURDIR)/rtl/$(UNIT).sv" synth
	TMPDIR=/tmp CAY_NETLIST=$(UNIT_DIR)/results/asap7/$(UNIT)/base/1_2_yosys.v CAY_TOP=$(UNIT) \
	  CAY_LIBS="$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  sta -no_init -no_splash -exit syn/timing.tcl 2>&1 | tee $(UNIT_DIR)/timing.log

clean:
	rm -rf $(BUILD)/elab $(BUILD)/test $(BUILD)/synth
