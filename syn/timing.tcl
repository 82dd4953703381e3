# Synthesized netlist timing at the slow corner

foreach lib [concat $::env(CAY_LIBS) [expr {[info exists ::env(CAY_MODEL_LIBS)] ? $::env(CAY_MODEL_LIBS) : ""}]] {
  read_liberty $lib
}
read_verilog $::env(CAY_NETLIST)
link_design $::env(CAY_TOP)
read_sdc [expr {[info exists ::env(CAY_SDC)] ? $::env(CAY_SDC) :
               [file join [file dirname [info script]] cay_acl.sdc]}]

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

# Sort clocked cells by the unit that holds them
proc unit_ends {cells} {
  set ends [dict create]
  foreach cell $cells {
    set name [get_full_name $cell]
    set cut [string first / $name]
    set unit [expr {$cut < 0 ? "top" : [string range $name 0 [expr {$cut - 1}]]}]
    dict lappend ends $unit $cell
  }
  return $ends
}

# Check that no AXI input reaches past the register window
proc axi_past_window {unit_ends} {
  set axi_inputs [get_ports -quiet s_axi_* -filter "direction == input"]
  set outside [all_outputs]
  dict for {unit ends} $unit_ends {
    if {$unit ne "u_window"} {
      set outside [concat $outside $ends]
    }
  }
  named_path "axi past window" $axi_inputs $outside
}

# List key and result port paths that end outside the unit of the port
proc port_reach {unit_ends result_owner} {
  foreach {label ports owner} [list \
      "key valid" [get_ports -quiet key_valid_i] u_frontend \
      "key data" [get_ports -quiet key_i*] u_frontend \
      "result ready" [get_ports -quiet result_ready_i] $result_owner] {
    dict for {unit ends} $unit_ends {
      if {$unit ne $owner} {
        named_path "reach $label to $unit" $ports $ends
      }
    }
  }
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
  set slot_bus [get_cells -hierarchical -quiet *u_slot*_q* \
                  -filter "is_hierarchical == 0 && name !~ *u_gate*"]
  set encoders [concat [leaf_cells u_resolve/bank_found_q*] [leaf_cells u_resolve/bank_entry_q*]]
  set rule [concat [leaf_cells u_resolve/rule_q*] [leaf_cells u_resolve/rule_hit_q*]]
  set trie_pins [concat [get_pins -quiet u_*_trie/gen_stage*/*/*/addr_in*] \
                   [get_pins -quiet u_*_trie/gen_stage*/*/*/ce_in]]
  set stage_cells [leaf_cells u_*_trie/gen_stage*/*]
  set root_cells [leaf_cells u_*_trie/u_root/*]
  set counter_cells [leaf_cells u_resolve/gen_counters.u_counters/*]
  set window_read [leaf_cells u_window/*u_read_response*]

  named_path "slot bus to tables" $slot_bus $clocked
  named_path "slot bus to banks" $slot_bus $banks
  named_path "hits to bank encoders" $banks $encoders
  set trie_macros [get_cells -quiet u_*_trie/gen_stage*/*/* -filter "ref_name =~ fake*"]
  named_path "trie access" $stage_cells $trie_pins
  named_path "trie data" $trie_macros $stage_cells
  named_path "root epoch select" $root_cells $root_cells
  named_path "counter bypass" $clocked $counter_cells
  named_path "window read mux" $clocked $window_read
  set operand_pins [list]
  foreach port {key_i* cover_i* key_epoch_i load_i} {
    set operand_pins [concat $operand_pins [get_pins -quiet u_array.gen_bank*/$port] \
                        [get_pins -quiet u_array/gen_bank*/$port]]
  }
  named_path "stage operand load" $clocked $operand_pins
  named_path "stage bank encode" $banks $encoders
  named_path "stage cross encode" $encoders $rule

  set unit_ends [unit_ends $clocked]
  axi_past_window $unit_ends
  port_reach $unit_ends u_resolve

  # Time the engine's load enable to the slot register gates of each unit
  set engine_cells [leaf_cells u_engine/*]
  set slot_gates [dict create]
  foreach latch [get_cells -hierarchical -quiet * -filter "ref_name =~ DLL*"] {
    set name [get_full_name $latch]
    if {[string match *slot* $name]} {
      dict lappend slot_gates [lindex [split $name /] 0] $latch
    }
  }
  dict for {unit gates} $slot_gates {
    named_path "engine to $unit slot gates" $engine_cells $gates
  }
} elseif {$top eq "cay_route"} {
  set unit_ends [unit_ends $clocked]
  axi_past_window $unit_ends
  port_reach $unit_ends u_result

  # Name the steps of each level
  foreach level {u_level1 u_level2 u_level3 u_route} {
    set level_macros [get_cells -quiet $level/*/* -filter "ref_name =~ fake*"]
    set level_cells [concat [leaf_cells $level/*] [leaf_cells $level/u_slot/*]]
    named_path "$level macro data" $level_macros $clocked
    named_path "$level to macros" $level_cells $level_macros
    named_path "$level logic" $level_cells $level_cells
  }
  # Flop to flop, leaving out the clock gate latches, which have half a cycle
  set flops [all_registers -edge_triggered]
  named_path "flop to flop" $flops $flops
  named_path "engine to slot registers" [concat [leaf_cells u_engine/*] [leaf_cells u_engine/*/*]] \
    $clocked
  named_path "window read mux" $clocked [leaf_cells u_window/*]
} elseif {$top eq "cay_tcam_bank"} {
  set entries [leaf_cells gen_entry*/*]
  set bank_registers [leaf_cells *_q*]
  named_path "stage compare" [concat $bank_registers $entries] [leaf_cells hits*]
  named_path "stage entry write" $bank_registers $entries
}

# Nets over the fan-out limit, grouped by net name with bit, instance and
# Yosys numbers cut out. Each group shows its largest net and the worst path
# through that net's driver.
set fanout_limit 64
set_max_fanout $fanout_limit [current_design]
set fanout_file [file rootname $detail]_fanout.rpt
report_check_types -max_fanout -violators -max_count 100000000 -no_line_splits > $fanout_file
set fanout_groups [dict create]
set file [open $fanout_file]
foreach line [split [read $file] "\n"] {
  if {![regexp {^(\S+)\s+\d+\s+(\d+)\s+-?[\d.]+ \(VIOLATED\)} $line -> driver loads]} {
    continue
  }
  set pin [get_pins -quiet $driver]
  if {[llength $pin] == 0} {
    set pin [get_ports -quiet $driver]
    set net $driver
  } else {
    set net [get_full_name [get_nets -of_objects $pin]]
  }
  regsub -all {\[[0-9]+\]} $net {[*]} key
  regsub -all {_[0-9]+_} $key {_*_} key
  if {[dict exists $fanout_groups $key]} {
    lassign [dict get $fanout_groups $key] count largest largest_pin largest_net
    incr count
    if {$loads > $largest} {
      set largest $loads
      set largest_pin $pin
      set largest_net $net
    }
    dict set fanout_groups $key [list $count $largest $largest_pin $largest_net]
  } else {
    dict set fanout_groups $key [list 1 $loads $pin $net]
  }
}
close $file
puts "fan-out limit $fanout_limit, [dict size $fanout_groups] groups"
dict for {key group} $fanout_groups {
  lassign $group count largest pin net
  set paths [find_timing_paths -path_delay max -through $pin -sort_by_slack]
  set slack [expr {[llength $paths] == 0 ? "none" : [format %.1f [get_property [lindex $paths 0] slack]]}]
  puts "fanout $key | nets $count | loads $largest | slack $slack | $net"
}

# Abstract the block for the top-level run, without the port delays that
# the top level supplies itself
if {[info exists ::env(CAY_MODEL)] && $::env(CAY_MODEL) ne ""} {
  unset_input_delay -clock clk_i [all_inputs]
  unset_output_delay -clock clk_i [all_outputs]

  # Zero the clock arc of every clock gate's AND cell, so that the model
  # carries no clock latency. write_timing_model takes the latency through
  # the gates from cell delays even for an ideal clock and subtracts it from
  # every output arc, while the top-level run keeps the clock ideal.
  set gate_arcs 0
  foreach latch [get_cells -hierarchical -quiet * -filter "ref_name =~ DLL*"] {
    set enable [get_nets -of_objects [get_pins -of_objects $latch -filter "direction == output"]]
    foreach load [get_pins -of_objects $enable -filter "direction == input"] {
      set gate [get_cells -of_objects $load]
      if {![string match AND* [get_property $gate ref_name]]} {
        continue
      }
      set output [get_pins -of_objects $gate -filter "direction == output"]
      foreach input [get_pins -of_objects $gate -filter "direction == input"] {
        if {[get_full_name $input] ne [get_full_name $load]} {
          set_assigned_delay -cell -from $input -to $output 0
          incr gate_arcs
        }
      }
    }
  }
  puts "clock gate arcs zeroed $gate_arcs"
  write_timing_model -library_name ${top}_model -cell_name $top $::env(CAY_MODEL)
  puts "model $::env(CAY_MODEL)"
}
puts "== end"
