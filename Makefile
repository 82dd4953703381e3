# Cayuga-ACL build targets

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

TOP := cay_acl
RTL_LIST := rtl/cay_acl.f
RTL_LIST_MIN := rtl/cay_acl_min.f
RTL_LIST_SMALL := rtl/cay_acl_small.f
WAIVERS := rtl/lint_waivers.vlt
MACRO_MODELS := $(sort $(wildcard dv/macros/*.sv))
# Leave the shared cay_ model bodies out of the macro names, because elab
# black-boxes every name and the gate-level build reads a Liberty file for each
MACRO_NAMES := $(filter-out cay_%,$(basename $(notdir $(MACRO_MODELS))))
NPROC := $(shell nproc)
BUILD := build

FLOW_HOME ?= /opt/orfs/flow
SYNTH_DIR := $(BUILD)/synth
SYNTH_RESULTS := $(SYNTH_DIR)/results/asap7/$(TOP)/base
SYNTH_REPORTS := $(SYNTH_DIR)/reports/asap7/$(TOP)/base
ORFS := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(TOP) WORK_HOME=$(CURDIR)/$(SYNTH_DIR) \
	NUM_CORES=$(NPROC)

# File lists and defines of each build
BUILD_ARGS_default := -F $(RTL_LIST)
BUILD_ARGS_min := -F $(RTL_LIST_MIN)
BUILD_ARGS_small := -F $(RTL_LIST_SMALL)
BUILD_ARGS_macros := -F $(RTL_LIST) +define+CAY_USE_MACROS $(MACRO_MODELS)
LINT_BUILDS := default min small macros route route_macros
ELAB_BUILDS := default min small route

# Route lookup builds, with their own top and waivers
ROUTE_TOP := cay_route
ROUTE_LIST := rtl/cay_route.f
BUILD_ARGS_route := -F $(ROUTE_LIST)
BUILD_ARGS_route_macros := -F $(ROUTE_LIST) +define+CAY_USE_MACROS $(MACRO_MODELS)
TOP_route := $(ROUTE_TOP)
TOP_route_macros := $(ROUTE_TOP)
WAIVERS_route := rtl/cay_route_waivers.vlt
WAIVERS_route_macros := $(WAIVERS_route)
build_top = $(or $(TOP_$(1)),$(TOP))
build_waivers = $(or $(WAIVERS_$(1)),$(WAIVERS))

# Builds that leave out one option. They stay out of make lint and make elab,
# because each costs about two minutes of CPU time there, and can be checked
# by name (for example: make lint-no_counters elab-no_counters).
BUILD_ARGS_no_src_trie := -F $(RTL_LIST) -GSrcTrieEn=0
BUILD_ARGS_no_port_range := -F $(RTL_LIST) -GPortRangeEn=0
BUILD_ARGS_no_counters := -F $(RTL_LIST) -GCountersEn=0

REGS_HEADER := sw/include/cay_acl_regs.h
REGS_CHECK := dv/tests/cases/cay_acl_regs_check.c

.PHONY: help lint lint-header lint-route-header elab test coverage model formal mutants synth synth-route synth-unit pnr pnr-route gate gate-reset gate-test \
	gate-functional clean

help:
	@echo "make lint    Verilator -Wall and slang on every build of $(TOP), and the register header"
	@echo "make elab    Yosys elaboration with latch, loop and driver checks"
	@echo "make test    simulation tests of dv/tests/list.txt, TEST_ARGS passed to dv/run_tests.py"
	@echo "make coverage line, branch and cover point coverage of the top-level tests"
	@echo "make model   protocol models (outside CI)"
	@echo "make formal  SymbiYosys proofs of dv/formal"
	@echo "make mutants one-line RTL faults of dv/mutants/mutants.tsv against their tests or eqy"
	@echo "make synth   ORFS synthesis on ASAP7 and timing at the slow corner"
	@echo "make synth-route the same for the route lookup at full size"
	@echo "make synth-unit UNIT=<module> [UNIT_PARAMS=...]  the same for one unit"
	@echo "make pnr [PNR_UNITS=...]  ORFS layout of each unit of syn/units.mk and its pass check"
	@echo "make pnr-<module>  the layout of one unit"
	@echo "make pnr-route [PNR_ROUTE_UNITS=...]  the same for the route lookup units, pnr-route-<unit> for one"
	@echo "make gate    gate-level reset check (Icarus) and top-level test (Verilator) of the small build"

lint: $(addprefix lint-,$(LINT_BUILDS)) lint-header lint-route-header
	@echo "lint passed"

# Compile the register header, then compare its offsets with the register map
# of the interface specification and its table codes and opcodes with the package
lint-header:
	@mkdir -p $(BUILD)/lint
	@echo "== lint register header"
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -I $(dir $(REGS_HEADER)) $(REGS_CHECK)
	sed -nE 's/^#define CAY_ACL_([A-Z_]+)_(OFFSET|BASE) +(0x[0-9A-F]+)u$$/\3 \1/p' $(REGS_HEADER) \
	  > $(BUILD)/lint/header_offsets.txt
	sed -nE '/^   \* - 0x/{s/.*- (0x[0-9A-F]+).*/\1/;N;s/\n +- ([A-Z_]+).*/ \1/p}' doc/interface.rst \
	  > $(BUILD)/lint/map_offsets.txt
	sed -nE 's/^#define CAY_ACL_((TABLE|OP)_[A-Z_]+) +([0-9]+)u$$/\1 \3/p' $(REGS_HEADER) \
	  | sed -E 's/([A-Z])([A-Z]*)_?/\1\L\2\E/g' | sort > $(BUILD)/lint/header_codes.txt
	sed -nE 's/^ +((Table|Op)[A-Za-z]+) += [0-9]+.d([0-9]+),?$$/\1 \3/p' rtl/cay_acl_pkg.sv \
	  | sort > $(BUILD)/lint/package_codes.txt
	test -s $(BUILD)/lint/header_offsets.txt && test -s $(BUILD)/lint/header_codes.txt
	diff $(BUILD)/lint/header_offsets.txt $(BUILD)/lint/map_offsets.txt
	diff $(BUILD)/lint/header_codes.txt $(BUILD)/lint/package_codes.txt
	@echo "register header: $$(wc -l < $(BUILD)/lint/header_offsets.txt) offsets and" \
	  "$$(wc -l < $(BUILD)/lint/header_codes.txt) codes agree"

ROUTE_REGS_HEADER := sw/include/cay_route_regs.h
ROUTE_REGS_CHECK := dv/tests/cases/cay_route_regs_check.c
ROUTE_SPEC := doc/route_interface.rst
ROUTE_PKG := rtl/cay_route_pkg.sv

# Compile the route register header, then compare its offsets with the register
# map of the route specification and the package, and its opcodes, table codes
# and result codes with the package
lint-route-header:
	@mkdir -p $(BUILD)/lint
	@echo "== lint route register header"
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -I $(dir $(ROUTE_REGS_HEADER)) $(ROUTE_REGS_CHECK)
	sed -nE 's/^#define CAY_ROUTE_([A-Z_]+)_(OFFSET|BASE) +(0x[0-9A-F]+)u$$/\3 \1/p' $(ROUTE_REGS_HEADER) \
	  > $(BUILD)/lint/route_header_offsets.txt
	sed -nE '/^   \* - 0x/{s/.*- (0x[0-9A-F]+).*/\1/;N;s/\n +- ([A-Z_]+).*/ \1/p}' $(ROUTE_SPEC) \
	  > $(BUILD)/lint/route_map_offsets.txt
	sed -nE 's/^ +localparam logic \[AxiAddrWidth-1:0\] Reg([A-Za-z]+) = 12.h([0-9A-F]+);$$/0x\2 \1/p' $(ROUTE_PKG) \
	  | sed -E 's/([a-z])([A-Z])/\1_\2/g;s/ ([A-Za-z_]+)$$/ \U\1/;s/_BASE$$//' > $(BUILD)/lint/route_package_offsets.txt
	sed -nE 's/^#define CAY_ROUTE_((TABLE|OP|RESULT)_[A-Z0-9_]+) +([0-9]+)u$$/\1 \3/p' $(ROUTE_REGS_HEADER) \
	  | sed -E 's/^RESULT_/STATUS_/;s/([A-Z])([A-Z]*)_?/\1\L\2\E/g' | sort > $(BUILD)/lint/route_header_codes.txt
	sed -nE 's/^ +((Table|Op|Status)[A-Za-z0-9]+) += [0-9]+.d([0-9]+),?$$/\1 \3/p' $(ROUTE_PKG) \
	  | sort > $(BUILD)/lint/route_package_codes.txt
	test -s $(BUILD)/lint/route_header_offsets.txt && test -s $(BUILD)/lint/route_header_codes.txt
	diff $(BUILD)/lint/route_header_offsets.txt $(BUILD)/lint/route_map_offsets.txt
	diff $(BUILD)/lint/route_header_offsets.txt $(BUILD)/lint/route_package_offsets.txt
	diff $(BUILD)/lint/route_header_codes.txt $(BUILD)/lint/route_package_codes.txt
	@echo "route register header: $$(wc -l < $(BUILD)/lint/route_header_offsets.txt) offsets and" \
	  "$$(wc -l < $(BUILD)/lint/route_header_codes.txt) codes agree"

lint-%:
	@echo "== lint $*"
	verilator --lint-only -Wall $(call build_waivers,$*) $(BUILD_ARGS_$*) --top-module $(call build_top,$*)
	slang -q -Werror $(BUILD_ARGS_$*) --top $(call build_top,$*)

# Read the macros as black boxes, so that every wrapper is elaborated as
# synthesis sees it and no memory is left to infer. read_slang ties a variable
# that is never assigned to x, so slang itself looks for those first.
ELAB_SCRIPT = read_slang -D SYNTHESIS -D CAY_USE_MACROS --keep-hierarchy \
	$(BUILD_ARGS_$(1)) $(MACRO_MODELS) $(addprefix --blackboxed-module ,$(MACRO_NAMES)) \
	--top $(call build_top,$(1)); \
	hierarchy -check -top $(call build_top,$(1)); \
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
	  $(MACRO_MODELS) --top $(call build_top,$*)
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

# The route lookup's units whose own tests pass, so that their rows run here
ROUTE_MUTANT_TABLE := dv/mutants/route_mutants.tsv
ROUTE_MUTANT_UNITS ?= frontend level result engine window

mutants:
	@status=0; \
	python3 dv/mutants/run.py $(MUTANT_ARGS) $(MUTANT_UNITS) || status=1; \
	echo "== route lookup mutants"; \
	python3 dv/mutants/run.py --table $(ROUTE_MUTANT_TABLE) $(MUTANT_ARGS) $(ROUTE_MUTANT_UNITS) || status=1; \
	exit $$status

# OpenSTA on one netlist: $(1) top, $(2) netlist, $(3) log, then extra variables
STA = TMPDIR=/tmp CAY_TOP=$(1) CAY_NETLIST=$(2) CAY_DETAIL=$(basename $(3)).rpt $(4) \
	CAY_LIBS="$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	sta -no_init -no_splash -exit syn/timing.tcl 2>&1 | grep -v '^Warning 1212' | tee $(3)

# The flat netlist of the whole block takes too much memory in OpenSTA, so the
# bank is timed on its own and the top level sees it as the model written then
synth:
	@test -f $(FLOW_HOME)/Makefile || { echo "ORFS not found in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@echo "== synth: ORFS yosys on ASAP7, work in $(SYNTH_DIR)"
	TMPDIR=/tmp $(ORFS) $(CURDIR)/$(SYNTH_RESULTS)/1_2_yosys.v
	@echo "== timing: OpenSTA on the synthesized netlist at the slow corner"
	python3 syn/timing_report.py split $(SYNTH_RESULTS)/1_2_yosys.v cay_tcam_bank \
	  $(SYNTH_DIR)/bank.v $(SYNTH_DIR)/top.v
	$(call STA,cay_tcam_bank,$(SYNTH_DIR)/bank.v,$(SYNTH_DIR)/timing_bank.log,\
	  CAY_MODEL=$(SYNTH_DIR)/cay_tcam_bank.lib)
	$(call STA,$(TOP),$(SYNTH_DIR)/top.v,$(SYNTH_DIR)/timing_top.log,\
	  CAY_MODEL_LIBS=$(SYNTH_DIR)/cay_tcam_bank.lib)
	python3 syn/timing_report.py report $(SYNTH_REPORTS)/synth_stat.txt \
	  $(SYNTH_DIR)/timing_bank.log $(SYNTH_DIR)/timing_top.log | tee $(SYNTH_DIR)/timing_summary.txt

# The route lookup at full size, on its own configuration and constraints
ROUTE_SYNTH_DIR := $(BUILD)/synth_route
ROUTE_SYNTH_RESULTS := $(ROUTE_SYNTH_DIR)/results/asap7/$(ROUTE_TOP)/base

synth-route:
	@test -f $(FLOW_HOME)/Makefile || { echo "ORFS not found in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(ROUTE_SYNTH_DIR)
	@echo "== synth-route: ORFS yosys on ASAP7, work in $(ROUTE_SYNTH_DIR)"
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/route_config.mk WORK_HOME=$(CURDIR)/$(ROUTE_SYNTH_DIR) NUM_CORES=$(NPROC) \
	  $(CURDIR)/$(ROUTE_SYNTH_RESULTS)/1_2_yosys.v
	@echo "== timing: OpenSTA on the synthesized netlist at the slow corner"
	$(call STA,$(ROUTE_TOP),$(ROUTE_SYNTH_RESULTS)/1_2_yosys.v,$(ROUTE_SYNTH_DIR)/timing.log,\
	  CAY_SDC=$(CURDIR)/syn/cay_route.sdc)
	python3 syn/timing_report.py report $(ROUTE_SYNTH_DIR)/reports/asap7/$(ROUTE_TOP)/base/synth_stat.txt \
	  $(ROUTE_SYNTH_DIR)/timing.log | tee $(ROUTE_SYNTH_DIR)/timing_summary.txt

# One unit at full size, for timing while the whole block is too slow to
# synthesize (for example: make synth-unit UNIT=cay_trie_stage)
UNIT ?= cay_tcam_bank
UNIT_PARAMS ?=
UNIT_DIR := $(BUILD)/synth_$(UNIT)
UNIT_BASE := $(UNIT_DIR)/results/asap7/$(UNIT)/base

synth-unit:
	@mkdir -p $(UNIT_DIR)
	@echo "== synth-unit: $(UNIT) $(UNIT_PARAMS), work in $(UNIT_DIR)"
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(UNIT_DIR) NUM_CORES=$(NPROC) \
	  DESIGN_NAME=$(UNIT) VERILOG_TOP_PARAMS="$(UNIT_PARAMS)" \
	  VERILOG_FILES="$(CURDIR)/rtl/cay_acl_pkg.sv $(CURDIR)/rtl/$(UNIT).sv" synth
	$(call STA,$(UNIT),$(UNIT_BASE)/1_2_yosys.v,$(UNIT_DIR)/timing.log)
	python3 syn/timing_report.py report $(UNIT_DIR)/reports/asap7/$(UNIT)/base/synth_stat.txt \
	  $(UNIT_DIR)/timing.log | tee $(UNIT_DIR)/timing_summary.txt

# Layout of each unit at the sizes of syn/units.mk, one unit at a time,
# then the pass check of syn/check_pnr.py on all of them
PNR_UNITS ?= cay_key_frontend cay_port_range cay_update_engine cay_reg_window cay_resolve \
	cay_trie_root cay_trie_result cay_trie_stage cay_tcam_bank
PNR_CORES ?= 4
PNR_DIR ?= $(BUILD)/pnr
# An earlier ORFS step (floorplan, place, cts, grt) and extra ORFS variables
# stop a run early for its reports
PNR_STEP ?= finish
PNR_FLOW_ARGS ?=

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	python3 syn/check_pnr.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) || status=1; \
	exit $$status

pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "== pnr $*: ORFS on ASAP7, work in $(PNR_DIR)/$*, $$(free -g | awk '/Mem/ {print $$7}') GB free"
	TMPDIR=/tmp /usr/bin/time -f "elapsed %e s, peak memory %M kB" -o $(PNR_DIR)/$*/run_time.txt \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_DIR))/$* NUM_CORES=$(PNR_CORES) \
	  DESIGN_NAME=$* VERILOG_FILES="$(CURDIR)/rtl/cay_acl_pkg.sv $(CURDIR)/rtl/$*.sv" \
	  $(PNR_FLOW_ARGS) $(PNR_STEP) > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/$*/flow.log; echo "pnr $* failed, log $(PNR_DIR)/$*/flow.log"; exit 1; }
	@cat $(PNR_DIR)/$*/run_time.txt

# Route lookup layout, on the route constraints. Each level form is a unit
# name of its own for the module cay_route_level.
PNR_ROUTE_UNITS ?= cay_route_window cay_route_result cay_route_frontend cay_route_level_upper \
	cay_route_level_route cay_route_engine
route_module = $(if $(filter cay_route_level_%,$(1)),cay_route_level,$(1))

pnr-route:
	@status=0; \
	for unit in $(PNR_ROUTE_UNITS); do \
	  $(MAKE) --no-print-directory pnr-route-$$unit || status=1; \
	done; \
	python3 syn/check_pnr.py $(foreach unit,$(PNR_ROUTE_UNITS),$(PNR_DIR)/$(unit):$(call route_module,$(unit))) \
	  || status=1; \
	exit $$status

pnr-route-%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "== pnr $*: ORFS on ASAP7, work in $(PNR_DIR)/$*, $$(free -g | awk '/Mem/ {print $$7}') GB free"
	TMPDIR=/tmp /usr/bin/time -f "elapsed %e s, peak memory %M kB" -o $(PNR_DIR)/$*/run_time.txt \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/route_units_config.mk WORK_HOME=$(abspath $(PNR_DIR))/$* \
	  NUM_CORES=$(PNR_CORES) DESIGN_NAME=$(call route_module,$*) DESIGN_NICKNAME=$* \
	  VERILOG_FILES="$(CURDIR)/rtl/cay_route_pkg.sv $(CURDIR)/rtl/$(call route_module,$*).sv" \
	  $(PNR_FLOW_ARGS) $(PNR_STEP) > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/$*/flow.log; echo "pnr $* failed, log $(PNR_DIR)/$*/flow.log"; exit 1; }
	@cat $(PNR_DIR)/$*/run_time.txt

# Gate level: the small build, synthesized by ORFS (outside CI). The reset
# check runs the netlist with the ASAP7 cell models in Icarus, and the
# top-level test runs it in Verilator with every cell replaced by its function.
GATE_DIR := $(BUILD)/gate
GATE_LIST := $(RTL_LIST_SMALL)

# Collect the -G overrides of a file list and of the lists it reads with -F
list_overrides = $(filter -G%,$(file < $(1))) \
	$(foreach list,$(patsubst -F:%,%,$(filter -F:%,$(subst -F ,-F:,$(file < $(1))))), \
	  $(call list_overrides,$(dir $(1))$(list)))
GATE_OVERRIDES := $(strip $(call list_overrides,$(GATE_LIST)))
GATE_PARAMS := $(subst =, ,$(patsubst -G%,%,$(GATE_OVERRIDES)))

GATE_SYNTH := $(GATE_DIR)/synth/results/asap7/$(TOP)/base/1_2_yosys.v
GATE_SYNTH_PARAMS := $(GATE_DIR)/synth/params.txt
GATE_NETLIST := $(GATE_DIR)/cay_acl_netlist.v
GATE_PKG := $(GATE_DIR)/cay_acl_netlist_pkg.sv
GATE_FUNCTIONAL := $(GATE_DIR)/cay_acl_netlist_functional.v
GATE_TEST ?= small_classify
GATE_TB_LIST ?= dv/tb/cay_acl_tb.f
# Take the seed that make test gives acl_$(GATE_TEST), so that both runs see the same keys
GATE_SEED ?= $(or $(shell python3 dv/run_tests.py --list 'acl_$(GATE_TEST)' 2>/dev/null \
	| sed -n 's/.* seed=\([0-9]*\).*/\1/p' | head -1),1)
GATE_JOBS ?= 2
ASAP7_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
MACRO_LIBS = $(foreach macro,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
GATE_TIME = /usr/bin/time -a -o $(GATE_DIR)/$(1)_time.txt -f "$(2) %e s, cpu %U s user %S s system, peak memory %M kB"

$(GATE_SYNTH): $(wildcard rtl/*.sv rtl/*.svh rtl/*.f) syn/config.mk
	@echo "== gate synth: $(TOP) with $(GATE_PARAMS)"
	rm -rf $(GATE_DIR)/synth
	@mkdir -p $(GATE_DIR)/synth
	TMPDIR=/tmp /usr/bin/time -f "synthesis %e s, cpu %U s, peak memory %M kB" \
	  -o $(GATE_DIR)/synth/run_time.txt \
	  $(ORFS) WORK_HOME=$(CURDIR)/$(GATE_DIR)/synth NUM_CORES=$(GATE_JOBS) \
	  VERILOG_TOP_PARAMS="$(GATE_PARAMS)" $(CURDIR)/$@
	echo "$(GATE_OVERRIDES)" > $(GATE_SYNTH_PARAMS)
	@cat $(GATE_DIR)/synth/run_time.txt

# Rename the netlist top, so that dv/gate/cay_acl_gate.sv can take its place
$(GATE_NETLIST): $(GATE_SYNTH)
	sed -E 's/^module $(TOP)([ (])/module cay_acl_netlist\1/' $< > $@
	@grep -q "^module cay_acl_netlist" $@ || { echo "no top module $(TOP) in $<"; exit 1; }

# Record the parameters that the netlist was synthesized with, for the wrapper
# to compare with the testbench's
$(GATE_PKG): $(GATE_SYNTH)
	{ echo "// Parameters of $(GATE_NETLIST), written by make"; \
	  echo "package cay_acl_netlist_pkg;"; \
	  for override in $$(cat $(GATE_SYNTH_PARAMS)); do \
	    name=$${override#-G}; echo "  localparam int unsigned $${name%%=*} = $${name#*=};"; \
	  done; \
	  echo "endpackage"; } > $@

# Replace every standard cell instance by the function of its cell in the
# Liberty files that synthesis mapped to, keeping the design hierarchy. The
# macros stay instances. Verilator takes time that grows with the square of
# the instances of one module to inline them, and it is two-state and ignores
# specify blocks, so the vendor models would add nothing here but that time.
# The integrated clock gates have no function and are read as empty cells.
# Synthesis does not use them, and check fails on the undriven net if it did.
gate-functional: $(GATE_FUNCTIONAL)

$(GATE_FUNCTIONAL): $(GATE_NETLIST)
	@echo "== gate functional netlist: cells replaced by their Liberty functions"
	rm -f $(GATE_DIR)/functional_time.txt
	cell_libs="$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p' | tr ' ' '\n' | grep asap7sc7p5t_)"; \
	test -n "$$cell_libs" || { echo "no ASAP7 cell Liberty files in the ORFS LIB_FILES"; exit 1; }; \
	$(call GATE_TIME,functional,yosys) yosys -q -l $(GATE_DIR)/functional.log -p " \
	  read_liberty -lib $(MACRO_LIBS); \
	  read_liberty -ignore_miss_func $$(echo $$cell_libs); \
	  read_verilog $<; \
	  hierarchy -check -top cay_acl_netlist; \
	  setattr -mod -set keep_hierarchy 1 cay_*; \
	  flatten; \
	  hierarchy -top cay_acl_netlist; \
	  select -assert-none t:*_ASAP7_*; \
	  opt_clean; \
	  check -assert; \
	  write_verilog -noattr $@" > /dev/null || \
	  { tail -20 $(GATE_DIR)/functional.log; echo "gate functional netlist failed, log $(GATE_DIR)/functional.log"; \
	    rm -f $@; exit 1; }
	@cat $(GATE_DIR)/functional_time.txt

gate: gate-reset gate-test

gate-reset: $(GATE_NETLIST)
	@test -n "$(ASAP7_MODELS)" || { echo "ASAP7 cell models not found under $(FLOW_HOME)"; exit 1; }
	@echo "== gate-reset: Icarus, netlist with the ASAP7 cell models from unknown state through reset"
	rm -f $(GATE_DIR)/reset_time.txt
	$(call GATE_TIME,reset,build) iverilog -g2012 -DSYNTHESIS -I rtl -s cay_gate_reset_tb \
	  -o $(GATE_DIR)/reset.vvp rtl/cay_acl_pkg.sv $(ASAP7_MODELS) $(MACRO_MODELS) $(GATE_NETLIST) \
	  dv/gate/cay_gate_reset_tb.sv 2>&1 | { grep -v "sorry: ifnone with an edge-sensitive path" || true; } \
	  | tee $(GATE_DIR)/reset_build.log
	$(call GATE_TIME,reset,run) vvp -n $(GATE_DIR)/reset.vvp 2>&1 | tee $(GATE_DIR)/reset.log
	@cat $(GATE_DIR)/reset_time.txt
	@grep -q "^TEST PASSED" $(GATE_DIR)/reset.log || { echo "gate-reset failed, log $(GATE_DIR)/reset.log"; exit 1; }

# Leave out Verilator's data-flow optimization and compile every file at -O0.
# On this netlist the first took a third of the verilation time, and -O1 took
# more than twice the compile time, while the test runs for under a minute.
GATE_OBJ := $(GATE_DIR)/obj
GATE_VERILATOR_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --timescale 1ns/1ps -fno-dfg +define+CAY_TB_NETLIST

gate-test: $(GATE_FUNCTIONAL) $(GATE_PKG)
	@echo "== gate-test: Verilator, top-level test $(GATE_TEST) on the netlist, $(GATE_OVERRIDES)"
	rm -rf $(GATE_OBJ) $(GATE_DIR)/test_time.txt
	$(call GATE_TIME,test,verilate) verilator $(GATE_VERILATOR_FLAGS) --top-module cay_acl_tb \
	  -Mdir $(GATE_OBJ) -o Vcay_acl_tb $(GATE_OVERRIDES) +incdir+rtl rtl/cay_acl_pkg.sv \
	  $(MACRO_MODELS) $(GATE_PKG) $(GATE_FUNCTIONAL) dv/gate/cay_acl_gate.sv -F $(GATE_TB_LIST) \
	  > $(GATE_DIR)/test_build.log 2>&1 || \
	  { tail -30 $(GATE_DIR)/test_build.log; echo "gate-test build failed, log $(GATE_DIR)/test_build.log"; exit 1; }
	$(call GATE_TIME,test,compile) $(MAKE) --no-print-directory -C $(GATE_OBJ) -f Vcay_acl_tb.mk \
	  -j $(GATE_JOBS) OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >> $(GATE_DIR)/test_build.log 2>&1 || \
	  { tail -30 $(GATE_DIR)/test_build.log; echo "gate-test build failed, log $(GATE_DIR)/test_build.log"; exit 1; }
	@cat $(GATE_DIR)/test_time.txt
	$(call GATE_TIME,test,test) $(GATE_OBJ)/Vcay_acl_tb +verilator+seed+$(GATE_SEED) \
	  +verilator+rand+reset+2 +TEST=$(GATE_TEST) 2>&1 | tee $(GATE_DIR)/test.log
	@cat $(GATE_DIR)/test_time.txt
	@! grep -qE "%Error|%Fatal|Assertion failed|TEST FAILED" $(GATE_DIR)/test.log && \
	  grep -q "TEST PASSED" $(GATE_DIR)/test.log || { echo "gate-test failed, log $(GATE_DIR)/test.log"; exit 1; }

clean:
	rm -rf $(BUILD)/elab $(BUILD)/test $(BUILD)/synth $(BUILD)/pnr $(BUILD)/gate
