# Timing of each corner after clock tree synthesis and after routing

# Count signal nets without wires, which names the step too
set cay_nets 0
set cay_unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr cay_nets
  if {[$net getWire] eq "NULL"} {
    incr cay_unrouted
  }
}
set cay_step [expr {$cay_unrouted < $cay_nets ? "route" : "cts"}]

set_propagated_clock [all_clocks]
sta::set_recovery_removal_checks_enabled 1

# Write the worst slack of each path group, then the worst paths
set summary [file join $::env(REPORTS_DIR) cay_${cay_step}_corners.rpt]
set paths [file join $::env(REPORTS_DIR) cay_${cay_step}_paths.rpt]
file delete -force $summary $paths
puts "cay: writing $summary"
set out [open $summary w]
puts $out "nets $cay_nets unrouted $cay_unrouted"
close $out
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set out [open $summary a]
    puts $out "corner $corner path_delay $delay"
    close $out
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 \
      -format end -digits 1 -no_line_splits >> $summary

    set out [open $paths a]
    puts $out "corner $corner path_delay $delay"
    close $out
    report_checks -scenes $corner -path_delay $delay -group_path_count 3 \
      -fields {fanout} -digits 1 >> $paths
  }
}
