# 360 MHz is 2777.8 ps, nine cycles a crossing, asap7 libraries are in ps and fF
create_clock -name clk -period 2777 [get_ports clk]

# The chip sits on a board with sources and sinks clocked by the same clock.
# Each side is given 1100 ps of the period for its own clock-to-output or setup
# time and the board, which leaves 1677 ps for the first and last stage here.
# The 100 ps minimums are the fastest external launch and the hold time of the
# receiving device. Every input is sampled by a register and every output but
# pready comes from one. pready is the ready_q register masked by rst, so the
# path from rst has 577 ps.
set board_max 1100
set board_input_min 100
set board_output_min -100

# ports of il_l1calo, which keep their names on the units. The obj_data
# input of il_mon is an output of il_out_fmt, so ports are told apart by
# direction as well.
set board_input_names {
  rst link_data link_valid link_sof fast_cmd psel penable pwrite paddr pwdata pstrb pprot m_axis_tready
}
set board_output_names {
  obj_data obj_valid obj_sof pready prdata pslverr irq m_axis_tdata m_axis_tvalid m_axis_tlast throttle
}

set top il_l1calo
foreach name {SYN_TOP DESIGN_NAME} {
  if {[info exists ::env($name)]} {
    set top $::env($name)
  }
}

set board_inputs {}
set board_outputs {}
set unit_inputs {}
set unit_outputs {}
foreach {ports names board unit} [list [all_inputs -no_clocks] $board_input_names board_inputs unit_inputs \
                                      [all_outputs] $board_output_names board_outputs unit_outputs] {
  foreach port $ports {
    set name [regsub {\[.*$} [get_full_name $port] {}]
    if {$name in $names} {
      lappend $board $port
    } elseif {$top eq "il_l1calo"} {
      error "port $name of il_l1calo is not among the board ports of [info script]"
    } else {
      lappend $unit $port
    }
  }
}

if {$top eq "il_l1calo"} {
  foreach {names ports} [list $board_input_names $board_inputs $board_output_names $board_outputs] {
    set present [lmap port $ports {regsub {\[.*$} [get_full_name $port] {}}]
    foreach name $names {
      if {$name ni $present} {
        error "board port $name of [info script] is not a port of il_l1calo"
      }
    }
  }
}

if {[llength $board_inputs] > 0} {
  set_input_delay -clock clk -max $board_max $board_inputs
  set_input_delay -clock clk -min $board_input_min $board_inputs
}
if {[llength $board_outputs] > 0} {
  set_output_delay -clock clk -max $board_max $board_outputs
  set_output_delay -clock clk -min $board_output_min $board_outputs
}

# The other end of a port between units is a register on the same clock
# tree, so its delays count from the clock at one of the unit's own registers
# (the first by name). Counted from the clock input they would ask for hold
# buffers on every such path, about 290 ps of them at WC behind the 400 ps
# clock tree of il_out_fmt.
if {[llength $unit_inputs] + [llength $unit_outputs] > 0} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend names [get_full_name $pin]
  }
  set reference [list -reference_pin [get_pins [lindex [lsort $names] 0]]]

  # The minimum delays are those of the neighbouring flip-flop (DFFHQx4, the
  # one synthesis maps to), one figure for both corners, taken from whichever
  # corner is harder. Its fastest clock to Q is 46 ps at BC (93 ps at WC). Its
  # hold time at transitions up to 80 ps on D and CLK is 39 ps at WC (23 ps at
  # BC). 20 ps of clock skew is allowed between the two registers.
  set neighbour_clock_to_q 46
  set neighbour_hold 39
  set skew_margin 20
  if {[llength $unit_inputs] > 0} {
    set_input_delay -clock clk -max $board_max {*}$reference $unit_inputs
    set_input_delay -clock clk -min [expr {$neighbour_clock_to_q - $skew_margin}] {*}$reference $unit_inputs
  }
  if {[llength $unit_outputs] > 0} {
    set_output_delay -clock clk -max $board_max {*}$reference $unit_outputs
    set_output_delay -clock clk -min [expr {-($neighbour_hold + $skew_margin)}] {*}$reference $unit_outputs
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
