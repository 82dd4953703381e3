# Synthesized netlist timing at the slow corner

foreach lib [concat $::env(CAY_LIBS) [expr {[info exists ::env(CAY_MODEL_LIBS)] ? $::env(CAY_MODEL_LIBS) : ""}]] {
  read_liberty $lib
}
read_verilog $::env(CAY_NETLIST)
link_design $::env(CAY_TOP)
read_sdc [file join [file dirname [info script]] cay_acl.sdc]

set top $::env(CAY_TOP)
set detail $::env(CAY_DETAIL)
file delete $detail

# Print one path as slack and arrival with its ends
proc path_line {label path_end} {
  set points [get_property $path_end points]
  puts [format "path %s | slack %.1f | arrival %.1f | %s -> %s" \
    $label [get_property $path_end slack] [get_property [lindex $points end] arrival] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Print the worst path between two sets, with its detail in the report file
proc named_path {label from to} {
  global detail
  if {[llength $from] == 0 || [llength $to] == 0} {
    puts "path $label | no cells matched"
    return
  }
  set paths [find_timing_paths -path_delay max -from $from -to $to -sort_by_slack]
  if {[llength $paths] == 0} {
    puts "path $label | no path"
    return
  }
  path_line $label [lindex $paths 0]
  set file [open $detail a]
  puts $file "== $label"
  close $file
  report_checks -path_delay max -from $from -to $to -fields {fanout cap slew} -digits 1 \
    >> $detail
}

proc leaf_cells {pattern} {
  return [get_cells -quiet $pattern -filter "is_hierarchical == 0"]
}

# Group paths by their ends, macros and block models counting as registers
set macros [get_cells -hierarchical -quiet * -filter "ref_name =~ fake*"]
set models [get_cells -hierarchical -quiet * -filter "ref_name =~ cay_tcam_* && is_hierarchical == 0"]
set clocked [concat [all_registers] $macros $models]
group_path -name reg2reg -from $clocked -to $clocked
group_path -name in2reg -from [all_inputs] -to $clocked
group_path -name reg2out -from $clocked -to [all_outputs]
group_path -name in2out -from [all_inputs] -to [all_outputs]
puts "== $top"
puts "detail $detail"
puts "instances [llength [get_cells -hierarchical * -filter {is_hierarchical == 0}]]"
puts "block models [llength $models]"

# Worst path of each group
foreach group {reg2reg in2reg reg2out in2out} {
  set paths [find_timing_paths -path_delay max -path_group $group -sort_by_slack]
  if {[llength $paths] == 0} {
    puts "path group $group | no path"
  } else {
    path_line "group $group" [lindex $paths 0]
    set file [open $detail a]
    puts $file "== group $group"
    close $file
    report_checks -path_delay max -path_group $group -fields {fanout cap slew} -digits 1 >> $detail
  }
}

# Ten worst register to register paths, one per end point
foreach path_end [find_timing_paths -path_delay max -path_group reg2reg -group_path_count 10 \
                    -endpoint_path_count 1 -sort_by_slack] {
  path_line "reg2reg" $path_end
}

# Paths that the architecture names
if {$top eq "cay_acl"} {
  set banks [get_cells -hierarchical -quiet * -filter "ref_name == cay_tcam_bank"]
  set slot_bus [concat [leaf_cells u_engine/bus_q*] [leaf_cells u_engine/slot_bus*]]
  set encoders [concat [leaf_cells u_resolve/bank_found_q*] [leaf_cells u_resolve/bank_entry_q*]]
  set rule [concat [leaf_cells u_resolve/rule_q*] [leaf_cells u_resolve/rule_hit_q*]]
  set trie_pins [concat [get_pins -quiet u_*_trie/gen_stage*/*/*/addr_in*] \
                   [get_pins -quiet u_*_trie/gen_stage*/*/*/ce_in]]
  set stage_cells [leaf_cells u_*_trie/gen_stage*/*]
  set root_cells [leaf_cells u_*_trie/u_root/*]
  set counter_cells [leaf_cells u_resolve/gen_counters.u_counters/*]
  set window_read [leaf_cells u_window/*rdata*]

  named_path "slot bus to tables" $slot_bus $clocked
  named_path "slot bus to banks" $slot_bus $banks
  named_path "hits to bank encoders" $banks $encoders
  named_path "trie access" $stage_cells $trie_pins
  named_path "root epoch select" $root_cells $root_cells
  named_path "counter bypass" $clocked $counter_cells
  named_path "window read mux" $clocked $window_read
  set operand_pins [list]
  foreach port {key_i* cover_i* key_epoch_i load_i} {
    set operand_pins [concat $operand_pins [get_pins -quiet u_array.gen_bank*/$port]]
  }
  named_path "stage operand load" $clocked $operand_pins
  named_path "stage bank encode" $banks $encoders
  named_path "stage cross encode" $encoders $rule
} elseif {$top eq "cay_tcam_bank"} {
  set entries [leaf_cells gen_entry*/*]
  set bank_registers [leaf_cells *_q*]
  named_path "stage compare" [concat $bank_registers $entries] [leaf_cells hits*]
  named_path "stage entry write" $bank_registers $entries
}

# Abstract the block for the top-level run, without the port delays that
# the top level supplies itself
if {[info exists ::env(CAY_MODEL)] && $::env(CAY_MODEL) ne ""} {
  unset_input_delay -clock clk_i [all_inputs]
  unset_output_delay -clock clk_i [all_outputs]
  write_timing_model -library_name ${top}_model -cell_name $top $::env(CAY_MODEL)
  puts "model $::env(CAY_MODEL)"
}
puts "== end"
