# Merge per-instance copies of parameter-free modules
#
# read_slang elaborates every instance as a module of its own, named
# <module>$<instance path>. The modules in CAY_MERGE_MODULES have no
# parameters, so their copies are identical. Keep one under the plain name,
# point every instance at it and let hierarchy drop the rest, so that each is
# mapped once. List leaves before the modules that hold them.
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
  set kept [lindex $copies 0]
  yosys rename $kept $base
  foreach copy $copies {
    yosys chtype -map $copy $base
  }
  puts "merge: $base from [llength $copies] copies"
}
yosys hierarchy -top $::env(DESIGN_NAME)
