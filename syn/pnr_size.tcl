source $::env(SCRIPTS_DIR)/load.tcl

load_design 1_synth.odb 1_synth.sdc

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set utilization [expr {$::env(IL_UTILIZATION) / 100.0}]
set margin $::env(CORE_MARGIN)

set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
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
set core_side [expr {sqrt($area / $utilization)}]
set pin_side [expr {$ports * 2 * $pitch * 1.25 / 4}]
set die [expr {ceil(max($core_side + 2 * $margin, $pin_side))}]

set result [open $::env(WORK_HOME)/size.txt w]
puts $result [format "area %.1f ports %d pitch %.3f core_side %.1f pin_side %.1f die %.0f core %.0f" \
  $area $ports $pitch $core_side $pin_side $die [expr {$die - $margin}]]
close $result
