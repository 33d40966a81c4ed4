source $::env(SCRIPTS_DIR)/load.tcl

load_design 1_synth.odb 1_synth.sdc

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set utilization [expr {$::env(IL_UTILIZATION) / 100.0}]
set margin $::env(CORE_MARGIN)

set area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $inst_area}]
  } else {
    set area [expr {$area + $inst_area}]
  }
}
set ports [llength [$block getBTerms]]

# The pins go on every second track of M4 and M5 around the die. A unit can
# have more ports than the die of its cells at 40% utilization has room for,
# and then the die is sized for its ports with a quarter of the places spare.
set tech [ord::get_db_tech]
set pitch 0.0
foreach name {M4 M5} {
  set pitch [expr {max($pitch, double([[$tech findLayer $name] getPitch]) / $units)}]
}
# Macros are packed more tightly than cells. At 40% the die of il_ro_buf,
# five sixths of it macros, was 298 um, and its detailed routing needed more
# than 24 GB.
set macro_utilization [expr {$::env(IL_MACRO_UTILIZATION) / 100.0}]
set core_side [expr {sqrt($area / $utilization + $macro_area / $macro_utilization)}]
set pin_side [expr {$ports * 2 * $pitch * 1.25 / 4}]
set die [expr {ceil(max($core_side + 2 * $margin, $pin_side))}]

set result [open $::env(WORK_HOME)/size.txt w]
puts $result [format "area %.1f macro_area %.1f ports %d pitch %.3f core_side %.1f pin_side %.1f die %.0f core %.0f" \
  $area $macro_area $ports $pitch $core_side $pin_side $die [expr {$die - $margin}]]
close $result
