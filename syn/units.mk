# Layout settings of each unit

# Die size and pins
# Each die is sized for its cells at about 40 % to 50 % utilization, because
# the row power vias that detailed routing holds in its region query grow with
# die area, not with cells. A die that its pins force larger than that says so
# below. Units with many pins place them at least three M4 or M5 tracks
# (0.144 um) apart, and a die given by DIE_AREA leaves at least 0.22 um of
# edge per pin, so that a third of the pin positions stay free. The floorplan
# takes either an area or a utilization, never both.
CAY_SPREAD_PINS = -min_distance 3 -min_distance_in_tracks

ifeq ($(DESIGN_NAME),cay_trie_stage)
  # 64 of the 1,024 words, on four 64 x 256 macros instead of sixteen 256 x
  # 256 macros, with the same logic but the row select. The 2,601 pins
  # (1,024 slot data bits in, 1,024 read-back bits out, two walk states) need
  # 572 um of edge, so the die is 144 um square, about 40 % with the macros.
  # Two columns of two macros are placed at the left and right sides, pins
  # facing the logic between them, 12 um from the die edge and from each
  # other, and no cell rows within 8 um of a macro.
  export VERILOG_TOP_PARAMS ?= Words 64
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 144 144
  export CORE_AREA = 1 1 143 143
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
  # 875 pins around about 4,100 um2 of cells
  export CORE_UTILIZATION = 45
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NAME),cay_update_engine)
  # 1,125 pins (1,040 slot data bits out) need 248 um of edge, about the
  # perimeter of a 45 % die for its cells, so the die is set a little larger
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 68 68
  export CORE_AREA = 1 1 67 67
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NAME),cay_reg_window)
  # 1,213 pins (1,040 read-back bits in) around the AXI logic and the
  # read-back register
  export CORE_UTILIZATION = 45
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NAME),cay_port_range)
  export CORE_UTILIZATION = 45
endif

ifeq ($(DESIGN_NAME),cay_resolve)
  # Full size: 2,048-bit hit vector, two 2048 x 39 action macros and sixteen
  # 128 x 64 counter register files, 2,323 pins. The action macros stand in
  # columns at the left and right sides like those of the trie units, and
  # their 166.6 um height with the margins sets the die height. The register
  # files stand in two back-to-back pairs of columns of four, so three bands
  # of logic lie between the columns. The width gives those bands about
  # 5,600 um2 of cells at 45 %.
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 200 192
  export CORE_AREA = 1 1 199 191
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
  export MACRO_PLACEMENT_TCL = $(CAY_ROOT)/syn/macro_resolve.tcl
  export CAY_MACRO_MARGIN = 12
  export CAY_FILE_GAP = 8
  # The counter flops reach the register file write data pins through short
  # wires. Hold repair met them with no margin, and the routed wires left
  # them 5.4 ps short at BC, so hold is repaired with a margin.
  export HOLD_SLACK_MARGIN = 50
  export MACRO_ROWS_HALO_X = 6
endif

ifeq ($(DESIGN_NAME),cay_trie_root)
  # Full size: two roots and the key's copy in flops. Its 2,504 pins (1,040
  # slot data bits in, 1,040 read-back bits out, the walk state out) need
  # 551 um of edge, so the die is 140 um square at about 24 %, larger than
  # its 4,600 um2 of cells need.
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 140 140
  export CORE_AREA = 1 1 139 139
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NAME),cay_trie_result)
  # 2,048 of the 16,384 entries: one row of two 2048 x 39 macros instead of
  # eight rows, with the same logic but the row select, 236 pins. The macros
  # are placed in columns like those of the trie stage, and their 166.6 um
  # height with the margins sets the die height.
  export VERILOG_TOP_PARAMS ?= Results 2048
  # The slot data inputs reach the macro write data pins through wires alone.
  # Hold repair at global routing met them with no margin, and the routed
  # wires then left them 29 ps short at WC, so hold is repaired with a margin.
  export HOLD_SLACK_MARGIN = 50
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 92 192
  export CORE_AREA = 1 1 91 191
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
  export MACRO_PLACEMENT_TCL = $(CAY_ROOT)/syn/macro_columns.tcl
  export CAY_MACRO_MARGIN = 12
  export CAY_MACRO_GAP = 12
  export MACRO_ROWS_HALO_X = 8
endif

# Route lookup units
# These are keyed by DESIGN_NICKNAME, because the two level forms share the
# module cay_route_level, and they read syn/route_config.mk through
# syn/route_units_config.mk.

ifeq ($(DESIGN_NICKNAME),cay_route_window)
  # 288 pins around about 2,100 um2 of cells
  export CORE_UTILIZATION = 45
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NICKNAME),cay_route_result)
  # 321 pins around about 2,100 um2 of cells
  export CORE_UTILIZATION = 45
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

ifeq ($(DESIGN_NICKNAME),cay_route_frontend)
  # Full size, 421 pins. The VRF table is one 2048 x 39 macro, placed at the
  # left side with its pins facing the logic, and its 166.6 um height with
  # the margins sets the die height. The width leaves about 7 um of rows
  # beside the macro for 376 um2 of cells.
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 48 192
  export CORE_AREA = 1 1 47 191
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
  export MACRO_PLACEMENT_TCL = $(CAY_ROOT)/syn/macro_side.tcl
  export CAY_MACRO_MARGIN = 12
  export MACRO_ROWS_HALO_X = 8
endif

ifeq ($(DESIGN_NICKNAME),cay_route_level_upper)
  # Level 1 form at a quarter of the word: 1,024-bit words of 11 entries on
  # one row of four 64 x 256 macros, with the stages of level 1. Every word
  # bit is a slot data input and a read-back output, so the full 4,096-bit
  # word would need about 1,890 um of edge for its 8,596 pins. The 2,452 pins
  # of this form need 539 um, so the die is 136 um square. The macros stand
  # in two columns like those of the trie stage.
  export VERILOG_TOP_PARAMS ?= WordBits 1024 Entries 11
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 136 136
  export CORE_AREA = 1 1 135 135
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
  export MACRO_PLACEMENT_TCL = $(CAY_ROOT)/syn/macro_columns.tcl
  export CAY_MACRO_MARGIN = 12
  export CAY_MACRO_GAP = 12
  export MACRO_ROWS_HALO_X = 8
endif

ifeq ($(DESIGN_NICKNAME),cay_route_level_route)
  # Route level form with two of the 80 rows: 512-bit words of 5 entries on
  # two rows of two 256 x 256 macros, with the two fanout and two mux stages
  # of the route level. Each row stands in its own column, and the 84 um
  # macro height with the margins sets the die height. The width leaves a
  # band of rows about 22 um wide between the columns for the 1,942 um2 of
  # cells.
  export VERILOG_TOP_PARAMS ?= Table TableRoute Buckets 512 RowWords 256 WordBits 512 Entries 5 \
    NextBuckets 20480 FanoutStages 2 MuxStages 2
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 128 204
  export CORE_AREA = 1 1 127 203
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
  export MACRO_PLACEMENT_TCL = $(CAY_ROOT)/syn/macro_columns.tcl
  export CAY_MACRO_MARGIN = 12
  export CAY_MACRO_GAP = 12
  export MACRO_ROWS_HALO_X = 8
endif

ifeq ($(DESIGN_NICKNAME),cay_route_engine)
  # Full size. The 8,320 pins (4,096 slot data bits out, 4,096 read-back
  # bits in) need 1,830 um of edge, so the die is 460 um square for about
  # 7,300 um2 of cells. The engine has no size parameter.
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 460 460
  export CORE_AREA = 1 1 459 459
  export PLACE_PINS_ARGS = $(CAY_SPREAD_PINS)
endif

# Per-corner timing and reset recovery reports for syn/check_pnr.py
export POST_CTS_TCL = $(CAY_ROOT)/syn/report_corners.tcl
export POST_FINAL_REPORT_TCL = $(CAY_ROOT)/syn/report_corners.tcl
