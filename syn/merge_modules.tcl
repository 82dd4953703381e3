# Merge per-instance copies of identical modules
#
# read_slang elaborates every instance as a module of its own, named
# <module>$<instance path>. Each module in CAY_MERGE_MODULES must have the same
# parameters and constants in every instance. Its copies are compared after
# numbering Yosys's internal names in order and cutting the instance path out
# of the names. If they match, one is kept under the plain name, every instance
# points at it and hierarchy drops the rest, so that it is mapped once. List
# leaves before the modules that hold them. Submodules that are not listed are
# compared by instance name only.

proc normalized_dump {module path} {
  set text [yosys tee -q -s result.string dump $module]
  set text [string map [list $path @] $text]

  # Number internal names in order of first use
  set numbers [dict create]
  set result ""
  set last 0
  foreach range [regexp -all -inline -indices {\$[^\s$]+\$[0-9]+} $text] {
    lassign $range first end
    set name [string range $text $first $end]
    if {![dict exists $numbers $name]} {
      dict set numbers $name [dict size $numbers]
    }
    append result [string range $text $last [expr {$first - 1}]] "\$n[dict get $numbers $name]"
    set last [expr {$end + 1}]
  }
  append result [string range $text $last end]
  return $result
}

set merge_modules [expr {[info exists ::env(CAY_MERGE_MODULES)] ? $::env(CAY_MERGE_MODULES) : ""}]
foreach base $merge_modules {
  set listing [yosys tee -q -s result.string ls]
  set copies [list]
  foreach line [split $listing "\n"] {
    set name [string trim $line]
    if {[string first "${base}\$" $name] == 0} {
      lappend copies $name
    }
  }
  if {[llength $copies] == 0} {
    puts "merge: no copies of $base"
    continue
  }

  # Check that every copy equals the first
  set kept [lindex $copies 0]
  set reference [normalized_dump $kept [string range $kept [string length "${base}\$"] end]]
  foreach copy [lrange $copies 1 end] {
    set path [string range $copy [string length "${base}\$"] end]
    if {[normalized_dump $copy $path] ne $reference} {
      error "merge: $copy differs from $kept"
    }
  }

  yosys rename $kept $base
  foreach copy $copies {
    yosys chtype -map $copy $base
  }
  puts "merge: $base from [llength $copies] identical copies"
}
yosys hierarchy -top $::env(DESIGN_NAME)
