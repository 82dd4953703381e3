# Route lookup synthesis configuration for ASAP7

CAY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CAY_RTL_LIST ?= $(CAY_ROOT)/rtl/cay_route.f

export PLATFORM = asap7
export DESIGN_NAME ?= cay_route
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources: the files named in the RTL list, the rest found by module name
export VERILOG_FILES = $(addprefix $(dir $(CAY_RTL_LIST)),$(filter %.sv,$(filter-out +% -%,$(file < $(CAY_RTL_LIST)))))
export VERILOG_INCLUDE_DIRS = $(CAY_ROOT)/rtl
export VERILOG_DEFINES = -D SYNTHESIS -D CAY_USE_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -y $(CAY_ROOT)/rtl --libext .sv
export SYNTH_ARGS = -noabc
# Keep the units as modules, so that resource sharing runs per module
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000
export SYNTH_CANONICALIZE_TCL = $(CAY_ROOT)/syn/merge_modules.tcl
export CAY_MERGE_MODULES ?= cay_clock_gate
export SDC_FILE = $(CAY_ROOT)/syn/cay_route.sdc

# Memory macros
CAY_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(CAY_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CAY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for synthesis, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Leave adders to the generic mapping instead of the platform full-adder cells
export ADDER_MAP_FILE :=

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
