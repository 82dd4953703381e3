# Layout settings of each unit

# Die size and pins
# Most units carry the 1,081-bit slot bus or a read-back bus, so they have far
# more pins than their cells need edge for. At the default spacing of two
# tracks the pin placer packs such pins side by side wherever their loads are,
# which left no horizontal routing at the die edge of the first trie stage
# layout. These units therefore place pins at least three M4 or M5 tracks
# (0.144 um) apart, and DIE_AREA and CORE_AREA give them at least 0.22 um of
# edge per pin, so that a third of the pin positions stay free. The floorplan
# takes either an area or a utilization, never both.
CAY_SPREAD_PINS = -min_distance 3 -min_distance_in_tracks

ifeq ($(DESIGN_NAME),cay_trie_stage)
  # One row of four 256 x 256 macros instead of four rows, with the same logic
  # but the row select. The macro placer put the four macros in a row on the
  # die edge, two of them with their pin edges 4 um from a neighbour's back,
  # and global routing overflowed beside the pin edges. Two columns of two
  # macros are placed at the left and right sides instead, pins facing the
  # logic between them, 12 um from the die edge and from each other, and no
  # cell rows within 8 um of a macro, so that the 525 pins of each macro have
  # a routing channel of their own. 2,635 pins.
  export VERILOG_TOP_PARAMS ?= Words 256
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 230 206
  export CORE_AREA = 1 1 229 205
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
  export MACRO_PLACEMENT_TCL = $(CAY_ROOT)/syn/macro_columns.tcl
  export CAY_MACRO_MARGIN = 12
  export CAY_MACRO_GAP = 12
  export MACRO_ROWS_HALO_X = 8
endif

ifeq ($(DESIGN_NAME),cay_tcam_bank)
  # Eight of the 128 rule entries, which are all alike. About 2,300 um2 of
  # cells and 553 pins. A 100 um die at 24 % held 1.0 million V1 shapes of the
  # row power vias in the router's region query, so the die is sized for the
  # cells at about 45 %, with the pins spread over its 288 um of edge.
  export VERILOG_TOP_PARAMS ?= Entries 8
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 74 74
  export CORE_AREA = 1 1 73 73
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NAME),cay_key_frontend)
  # 2,879 pins around 3,800 um2 of cells. At 45 % utilization the pins took
  # three quarters of the positions of a 94 um die, and detailed routing
  # passed 6.5 GB within its first pass.
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 160 160
  export CORE_AREA = 1 1 159 159
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NAME),cay_update_engine)
  # 3,253 pins around 2,100 um2 of cells
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 180 180
  export CORE_AREA = 1 1 179 179
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NAME),cay_reg_window)
  export CORE_UTILIZATION = 45
endif

ifeq ($(DESIGN_NAME),cay_port_range)
  export CORE_UTILIZATION = 45
endif

ifeq ($(DESIGN_NAME),cay_resolve)
  # Full size: 2,048-bit hit vector, two 2048 x 39 action macros and sixteen
  # 128 x 64 counter register files, 4,307 pins. Every macro pin sits on the
  # macro's left edge, so the halo keeps 6 um of routing beside it.
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 240 240
  export CORE_AREA = 1 1 239 239
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
  export MACRO_PLACE_HALO = 6 6
  export MACRO_ROWS_HALO_X = 6
endif

ifeq ($(DESIGN_NAME),cay_trie_root)
  # Full size: two roots and the key's copy in flops, 2,521 pins
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 140 140
  export CORE_AREA = 1 1 139 139
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NAME),cay_trie_result)
  # 2,048 of the 16,384 entries: one row of two 2048 x 39 macros instead of
  # eight rows, with the same logic but the row select. The macros are placed
  # in columns like those of the trie stage. 1,240 pins.
  export VERILOG_TOP_PARAMS ?= Results 2048
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 126 192
  export CORE_AREA = 1 1 125 191
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
  export MACRO_PLACEMENT_TCL = $(CAY_ROOT)/syn/macro_columns.tcl
  export CAY_MACRO_MARGIN = 12
  export CAY_MACRO_GAP = 12
  export MACRO_ROWS_HALO_X = 8
endif

# Per-corner timing and reset recovery reports for syn/check_pnr.py
export POST_CTS_TCL = $(CAY_ROOT)/syn/report_corners.tcl
export POST_FINAL_REPORT_TCL = $(CAY_ROOT)/syn/report_corners.tcl
