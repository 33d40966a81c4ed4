set out $::env(SYN_OUT)

suppress_msg 1212
foreach lib [concat $::env(SYN_STD_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $::env(SYN_TOP)
read_sdc [file dirname [file normalize [info script]]]/constraints.sdc

# rst is timed like every other input. Synthesis buffers it inside each unit
# without wires, and no run times the net from the pin to the units, so the
# slack left on its paths is reported apart as the time that net may take.
set result [open $out/timing.txt w]
puts $result [format "period %.1f" [get_property [get_clocks clk] period]]

proc worst {args} {
  set ends [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return none
  }
  set end [lindex $ends 0]
  return [format "%.1f %s" [expr {[$end slack] * 1e12}] [get_full_name [$end pin]]]
}

with_output_to_variable checks {check_setup -verbose -no_input_delay -no_output_delay \
  -multiple_clock -no_clock -unconstrained_endpoints -loops -generated_clocks}
set file [open $out/timing_checks.txt w]
puts $file [string trim $checks]
close $file
set problems [llength [regexp -all -inline -line {^.*\S.*$} $checks]]
puts $result "check_setup $problems"

puts $result "setup [worst -path_delay max]"
puts $result "hold [worst -path_delay min]"
puts $result "ports [worst -path_delay max -to [all_outputs]]"
puts $result "reset_registers [worst -path_delay max -from [get_ports rst] -to [all_registers -data_pins]]"
puts $result "reset_outputs [worst -path_delay max -from [get_ports rst] -to [all_outputs]]"

# per unit, by the unit that holds the end point
if {$::env(SYN_MODE) eq "chip"} {
  foreach cell [get_cells *] {
    if {[get_property $cell is_hierarchical]} {
      set name [get_full_name $cell]
      puts $result "unit $name [worst -path_delay max -to [get_cells $name/*]]"
    }
  }
} else {
  puts $result "unit $::env(SYN_TOP) [worst -path_delay max]"
}
close $result

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -digits 1 > $out/timing_paths.txt
report_checks -path_delay min -digits 1 >> $out/timing_paths.txt
