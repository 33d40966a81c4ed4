# 360 MHz, asap7 libraries are in ps and fF
create_clock -name clk -period 2780 [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# The chip sits on a board with sources and sinks clocked by the same clock.
# Each side is given 1100 ps of the period for its own clock-to-output or setup
# time and the board, which leaves 1680 ps for the first and last stage here.
# The 100 ps minimums are the fastest external launch and the hold time of the
# receiving device. pready is the one output decoded
# straight from inputs (psel, penable), so it has 580 ps inside the chip.
set reference {}
set input_min 100
set output_min -100
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "il_l1calo"} {
  # The other end of a unit port is a register on the same clock tree, so in
  # the unit's layout the port delays count from the clock at one of its own
  # registers (the first by name). Counted from the clock input they would
  # ask for hold buffers on every input path, about 290 ps of them at WC
  # behind the 400 ps clock tree of il_out_fmt.
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend names [get_full_name $pin]
  }
  set reference [list -reference_pin [get_pins [lindex [lsort $names] 0]]]

  # The minimum delays of a unit port are those of the neighbouring
  # flip-flop (DFFHQx4, the one synthesis maps to), one figure for both
  # corners, taken from whichever corner is harder. Its fastest clock to Q is
  # 46 ps at BC (93 ps at WC). Its hold time at transitions up to 80 ps on D
  # and CLK is 39 ps at WC (23 ps at BC). 20 ps of clock skew is allowed
  # between the two registers.
  set neighbour_clock_to_q 46
  set neighbour_hold 39
  set skew_margin 20
  set input_min [expr {$neighbour_clock_to_q - $skew_margin}]
  set output_min [expr {-($neighbour_hold + $skew_margin)}]
}

set_input_delay -clock clk -max 1100 {*}$reference $inputs
set_input_delay -clock clk -min $input_min {*}$reference $inputs
set_output_delay -clock clk -max 1100 {*}$reference $outputs
set_output_delay -clock clk -min $output_min {*}$reference $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs
