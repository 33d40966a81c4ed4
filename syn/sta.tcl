set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set here [file dirname [file normalize [info script]]]

suppress_msg 1212
foreach lib [concat $::env(SYN_STD_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc $here/constraints.sdc

# The reset net is left unbuffered by synthesis and is buffered in layout, so
# its paths are timed only there.
set_false_path -from [get_ports rst]

set result [open $out/timing.txt w]

proc ps {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

proc pin_instance {pin} {
  set name [get_full_name $pin]
  set slash [string last / $name]
  if {$slash < 0} {
    return ""
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

# cells between start and end point, buffers included
proc logic_depth {path} {
  set pins [$path pins]
  set first [pin_instance [lindex $pins 0]]
  set last [pin_instance [lindex $pins end]]
  set cells {}
  foreach pin $pins {
    set cell [pin_instance $pin]
    if {$cell ne "" && $cell ne $first && $cell ne $last} {
      dict set cells $cell 1
    }
  }
  return [dict size $cells]
}

proc path_line {tag path_end} {
  set path [$path_end path]
  set start [get_full_name [[$path start_path] pin]]
  set end [get_full_name [$path_end pin]]
  return "$tag [ps [$path_end slack]] [logic_depth $path] $start $end"
}

proc worst {args} {
  set ends [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return ""
  }
  return [lindex $ends 0]
}

# design checks: unclocked registers, unconstrained endpoints, loops
# A register loaded from rst alone (a reset delayed by one cycle) has no timed
# path here, since paths from rst are false, so check_setup lists it as
# unconstrained. Such end points are written apart and not counted.
with_output_to_variable text {check_setup -verbose}
set reset_port [get_full_name [get_ports rst]]
set counted {}
set reset_only {}
set header ""
foreach line [split [string trim $text] \n] {
  if {[string match "Warning:*" $line]} {
    if {$header ne "" && ![string match "*unconstrained endpoint*" $header]} {
      lappend counted $header
    }
    set header $line
    continue
  }
  set name [string trim $line]
  if {[string match "*unconstrained endpoint*" $header] && $name ne ""} {
    set starts {}
    foreach start [get_fanin -to [get_pins $name] -flat -startpoints_only] {
      lappend starts [get_full_name $start]
    }
    if {$starts eq [list $reset_port]} {
      lappend reset_only $name
      continue
    }
  }
  if {$header ne ""} {
    lappend counted $header
    set header ""
  }
  lappend counted $line
}
if {$header ne "" && ![string match "*unconstrained endpoint*" $header]} {
  lappend counted $header
}
set problems [open $out/timing_checks.txt w]
if {[llength $counted] > 0} {
  puts $problems [join $counted \n]
}
foreach name $reset_only {
  puts $problems "loaded from rst alone, timed in layout: $name"
}
close $problems
puts $result "check_setup [llength $counted]"

foreach {tag min_max} {setup max hold min} {
  set path_end [worst -path_delay $min_max]
  if {$path_end eq ""} {
    puts $result "worst_$tag none"
  } else {
    puts $result [path_line worst_$tag $path_end]
  }
}
puts $result "tns [format %.1f [total_negative_slack -max]]"

# per unit, by the unit that holds the end point
set units {}
if {$::env(SYN_MODE) eq "chip"} {
  foreach cell [get_cells *] {
    if {[get_property $cell is_hierarchical]} {
      lappend units $cell
    }
  }
}
foreach unit $units {
  set name [get_full_name $unit]
  set path_end [worst -path_delay max -to [get_cells $name/*]]
  if {$path_end eq ""} {
    puts $result "unit $name none"
  } else {
    puts $result [path_line "unit $name" $path_end]
  }
}
if {$::env(SYN_MODE) ne "chip"} {
  set path_end [worst -path_delay max]
  puts $result [path_line "unit $top" $path_end]
}
set path_end [worst -path_delay max -to [all_outputs]]
if {$path_end ne ""} {
  puts $result [path_line "unit ports" $path_end]
}

# clock-gate enables, a setup check at the ENA pin of every gate
set gate_pins {}
foreach cell [get_cells -hierarchical -filter "ref_name =~ ICG*" *] {
  lappend gate_pins [get_pins [get_full_name $cell]/ENA]
}
puts $result "gate_checks [llength $gate_pins]"
if {[llength $gate_pins] > 0} {
  set path_end [worst -path_delay max -to $gate_pins]
  if {$path_end eq ""} {
    puts $result "gate_setup none"
  } else {
    puts $result [path_line gate_setup $path_end]
  }
}

# ten worst end points
set rank 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack] {
  incr rank
  if {$rank > 10} {
    break
  }
  puts $result [path_line "path $rank" $path_end]
}
puts $result "end"
close $result

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/timing_paths.txt
report_checks -path_delay min -group_path_count 3 -digits 1 > $out/timing_hold.txt
