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
puts $result [format "period %.1f" [get_property [get_clocks clk] period]]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set ends [find_timing_paths -corner $corner -path_delay $min_max -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      error "no timed path at corner $corner ($check)"
    }
    puts $result [format "%s %s %.1f" $check $corner [expr {[[lindex $ends 0] slack] * 1e12}]]
  }
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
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
set units [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
  }
}
set core [$block getCoreArea]
puts $result "cells $cells"
puts $result [format "area %.1f" $area]
puts $result [format "core %.1f" [expr {double([$core dx]) * [$core dy] / ($units * $units)}]]
close $result
