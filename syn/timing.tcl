# Synthesized netlist timing at the slow corner

foreach lib $::env(CAY_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CAY_NETLIST)
link_design $::env(CAY_TOP)
read_sdc [file join [file dirname [info script]] cay_acl.sdc]

# Count cells and macros
set cells [get_cells -hierarchical *]
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
puts "cells: [llength $cells]"
puts "macros: [llength $macros]"

# Group paths by their ends, leaving register to register paths in clk_i
set clocked [concat [all_registers] $macros]
group_path -name in2out -from [all_inputs] -to [all_outputs]
group_path -name in2reg -from [all_inputs] -to $clocked
group_path -name reg2out -from $clocked -to [all_outputs]

# Write the worst path of each group, then print each worst slack
set report [file join [file dirname $::env(CAY_NETLIST)] timing_paths.rpt]
report_checks -path_delay max -group_path_count 1 -digits 1 > $report
puts "worst path of each group: $report"
report_checks -path_delay max -group_path_count 1 -digits 1 -format end
