# Macro columns of the trie units

# Every pin of a fakeram7 macro is on its left edge. Place the macros in two
# columns at the die's left and right sides, the left column mirrored, so that
# both pin edges face the logic between the columns. The space between a macro
# and the die edge and between the two macros of a column is left for routing.
set cay_block [ord::get_db_block]
set cay_dbu [$cay_block getDbUnitsPerMicron]
set cay_die [$cay_block getDieArea]
set cay_die_width [expr {[$cay_die dx] / double($cay_dbu)}]
set cay_die_height [expr {[$cay_die dy] / double($cay_dbu)}]

# Find the macros in column order
set cay_macros {}
foreach inst [$cay_block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend cay_macros [list [$inst getName] $inst]
  }
}
set cay_macros [lsort -dictionary -index 0 $cay_macros]
set cay_count [llength $cay_macros]
if {$cay_count == 0 || $cay_count % 2 != 0} {
  error "macro columns: expected an even number of macros, found $cay_count"
}
set cay_rows [expr {$cay_count / 2}]

# Center each column vertically
set cay_master [[lindex $cay_macros 0 1] getMaster]
set cay_width [expr {[$cay_master getWidth] / double($cay_dbu)}]
set cay_height [expr {[$cay_master getHeight] / double($cay_dbu)}]
set cay_gap $::env(CAY_MACRO_GAP)
set cay_margin $::env(CAY_MACRO_MARGIN)
set cay_column_height [expr {$cay_rows * $cay_height + ($cay_rows - 1) * $cay_gap}]
set cay_bottom [expr {($cay_die_height - $cay_column_height) / 2.0}]
if {$cay_bottom < $cay_margin} {
  error "macro columns: die height $cay_die_height um too small for $cay_rows macros"
}

# Place the left column mirrored, the right column as drawn
set cay_index 0
foreach entry $cay_macros {
  set column [expr {$cay_index / $cay_rows}]
  set row [expr {$cay_index % $cay_rows}]
  set y [expr {$cay_bottom + $row * ($cay_height + $cay_gap)}]
  if {$column == 0} {
    set x $cay_margin
    set orientation MY
  } else {
    set x [expr {$cay_die_width - $cay_margin - $cay_width}]
    set orientation R0
  }
  puts "cay: macro [lindex $entry 0] at $x $y $orientation"
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  incr cay_index
}
