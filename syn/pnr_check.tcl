source $::env(SCRIPTS_DIR)/load.tcl

foreach file {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $::env(RESULTS_DIR)/$file]} {
    error "$::env(RESULTS_DIR)/$file not found"
  }
}
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set result [open $::env(WORK_HOME)/check.txt w]
foreach clock [all_clocks] {
  puts $result [format "clock %s %.1f" [get_name $clock] [get_property $clock period]]
}

proc ps {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

proc worst_path {corner min_max} {
  set ends [find_timing_paths -corner $corner -path_delay $min_max \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    error "no timed path at corner $corner ($min_max)"
  }
  set end [lindex $ends 0]
  return [list [ps [$end slack]] [get_full_name [lindex [[$end path] pins] end]] \
    [get_full_name [$end pin]]]
}

# worst slack and total negative slack, then the worst path of each check
foreach corner $::env(CORNERS) {
  set setup [worst_path $corner max]
  set hold [worst_path $corner min]
  puts $result [format "corner %s %s %s %s %s" $corner \
    [lindex $setup 0] [format %.1f [total_negative_slack -corner $corner -max]] \
    [lindex $hold 0] [format %.1f [total_negative_slack -corner $corner -min]]]
  puts $result [join [list path $corner setup {*}$setup]]
  puts $result [join [list path $corner hold {*}$hold]]
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1} {
    incr nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
}
puts $result "nets $nets"
puts $result "unrouted $unrouted"

# logic cells and macros, without fill, decap and tap cells
set cells 0
set area 0.0
set macros 0
set gates 0
set units [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[string match FILLER* $name] || [string match DECAP* $name] || [string match TAPCELL* $name]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  if {[string match ICG* $name]} {
    incr gates
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}
set die [$block getDieArea]
puts $result "cells $cells"
puts $result "macros $macros"
puts $result "gates $gates"
puts $result [format "area %.1f" $area]
puts $result [format "die %.2f %.2f" [expr {double([$die dx]) / $units}] [expr {double([$die dy]) / $units}]]
set core [$block getCoreArea]
puts $result [format "core %.2f %.2f" [expr {double([$core dx]) / $units}] [expr {double([$core dy]) / $units}]]
puts $result "end"
close $result
