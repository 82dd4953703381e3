# Macro at the left side

# Every pin of a fakeram7 macro is on its left edge. Place the one macro at
# the die's left side, mirrored, so that its pin edge faces the logic, and
# center it vertically with at least the margin above and below.
set cay_block [ord::get_db_block]
set cay_dbu [$cay_block getDbUnitsPerMicron]
set cay_die_height [expr {[[$cay_block getDieArea] dy] / double($cay_dbu)}]
set cay_margin $::env(CAY_MACRO_MARGIN)

# Find the macro
set cay_macros {}
foreach inst [$cay_block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend cay_macros $inst
  }
}
if {[llength $cay_macros] != 1} {
  error "macro side: expected one macro, found [llength $cay_macros]"
}
set cay_macro [lindex $cay_macros 0]

# Center it on the left side
set cay_height [expr {[[$cay_macro getMaster] getHeight] / double($cay_dbu)}]
set cay_bottom [expr {($cay_die_height - $cay_height) / 2.0}]
if {$cay_bottom < $cay_margin} {
  error "macro side: die height $cay_die_height um too small for the macro"
}
puts "cay: macro [$cay_macro getName] at $cay_margin $cay_bottom MY"
place_macro -macro_name [$cay_macro getName] -location [list $cay_margin $cay_bottom] -orientation MY
