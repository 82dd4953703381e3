# Macro columns of the resolve

# Every pin of a fakeram7 macro and of a fakeregfile is on its left edge. The
# two action macros stand at the die's left and right sides, the left one
# mirrored, with their pins facing the logic between them. The register files
# of the counters stand in two back-to-back pairs of columns, so that each
# column's pins face a band of logic and the die holds three bands.
set cay_block [ord::get_db_block]
set cay_dbu [$cay_block getDbUnitsPerMicron]
set cay_die [$cay_block getDieArea]
set cay_die_width [expr {[$cay_die dx] / double($cay_dbu)}]
set cay_die_height [expr {[$cay_die dy] / double($cay_dbu)}]
set cay_margin $::env(CAY_MACRO_MARGIN)
set cay_file_gap $::env(CAY_FILE_GAP)
set cay_rows 4

# Sort the macros by master, then by name
set cay_tall {}
set cay_files {}
foreach inst [$cay_block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match fakeram7_* [$master getName]]} {
    lappend cay_tall [list [$inst getName] $inst]
  } else {
    lappend cay_files [list [$inst getName] $inst]
  }
}
set cay_tall [lsort -dictionary -index 0 $cay_tall]
set cay_files [lsort -dictionary -index 0 $cay_files]
if {[llength $cay_tall] != 2 || [llength $cay_files] % (2 * $cay_rows) != 0} {
  error "resolve macros: expected 2 action macros and a multiple of [expr {2 * $cay_rows}] register files"
}

# Measure both masters
proc cay_size {entry} {
  set master [[lindex $entry 1] getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}
lassign [cay_size [lindex $cay_tall 0]] cay_tall_width cay_tall_height
lassign [cay_size [lindex $cay_files 0]] cay_file_width cay_file_height

# Place the action macros
set cay_tall_bottom [expr {($cay_die_height - $cay_tall_height) / 2.0}]
if {$cay_tall_bottom < $cay_margin} {
  error "resolve macros: die height $cay_die_height um too small for the action macros"
}
set cay_right_x [expr {$cay_die_width - $cay_margin - $cay_tall_width}]
puts "cay: macro [lindex $cay_tall 0 0] at $cay_margin $cay_tall_bottom MY"
place_macro -macro_name [lindex $cay_tall 0 0] -location [list $cay_margin $cay_tall_bottom] -orientation MY
puts "cay: macro [lindex $cay_tall 1 0] at $cay_right_x $cay_tall_bottom R0"
place_macro -macro_name [lindex $cay_tall 1 0] -location [list $cay_right_x $cay_tall_bottom] -orientation R0

# Stack the register files four to a column and split the width left between
# the action macros into equal bands
set cay_pairs [expr {[llength $cay_files] / (2 * $cay_rows)}]
set cay_inner [expr {$cay_die_width - 2 * ($cay_margin + $cay_tall_width)}]
set cay_band [expr {($cay_inner - $cay_pairs * 2 * $cay_file_width) / ($cay_pairs + 1)}]
if {$cay_band < 2 * $cay_margin} {
  error "resolve macros: die width $cay_die_width um leaves bands of $cay_band um"
}
set cay_column_height [expr {$cay_rows * $cay_file_height + ($cay_rows - 1) * $cay_file_gap}]
set cay_file_bottom [expr {($cay_die_height - $cay_column_height) / 2.0}]
if {$cay_file_bottom < $cay_margin} {
  error "resolve macros: die height $cay_die_height um too small for $cay_rows register files"
}

# Place each pair back to back, the left column as drawn and the right one mirrored
set cay_index 0
foreach entry $cay_files {
  set pair [expr {$cay_index / (2 * $cay_rows)}]
  set column [expr {($cay_index / $cay_rows) % 2}]
  set row [expr {$cay_index % $cay_rows}]
  set x [expr {$cay_margin + $cay_tall_width + ($pair + 1) * $cay_band + (2 * $pair + $column) * $cay_file_width}]
  set y [expr {$cay_file_bottom + $row * ($cay_file_height + $cay_file_gap)}]
  if {$column == 0} {
    set orientation R0
  } else {
    set orientation MY
  }
  puts "cay: macro [lindex $entry 0] at $x $y $orientation"
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  incr cay_index
}
