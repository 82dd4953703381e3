# Layout settings of each unit

# Reduced sizes and floorplan, keyed by the top module
ifeq ($(DESIGN_NAME),cay_trie_stage)
  # One row of four 256 x 256 macros instead of four rows
  export VERILOG_TOP_PARAMS ?= Words 256
  export CORE_UTILIZATION = 35
endif

ifeq ($(DESIGN_NAME),cay_tcam_bank)
  # Eight of the 128 rule entries, which are all alike
  export VERILOG_TOP_PARAMS ?= Entries 8
  export CORE_UTILIZATION = 50
endif

ifeq ($(DESIGN_NAME),cay_key_frontend)
  export CORE_UTILIZATION = 45
endif

ifeq ($(DESIGN_NAME),cay_update_engine)
  export CORE_UTILIZATION = 45
endif

ifeq ($(DESIGN_NAME),cay_reg_window)
  export CORE_UTILIZATION = 45
endif

ifeq ($(DESIGN_NAME),cay_port_range)
  export CORE_UTILIZATION = 45
endif

# Per-corner timing and reset recovery reports for syn/check_pnr.py
export POST_CTS_TCL = $(CAY_ROOT)/syn/report_corners.tcl
export POST_FINAL_REPORT_TCL = $(CAY_ROOT)/syn/report_corners.tcl
