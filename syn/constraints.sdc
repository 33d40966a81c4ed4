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
# A unit laid out alone gets the same budget on every one of its ports, which
# is stricter than in the chip, where most unit ports meet registers of the
# neighbouring unit.
set_input_delay -clock clk -max 1100 $inputs
set_input_delay -clock clk -min 100 $inputs
set_output_delay -clock clk -max 1100 $outputs
set_output_delay -clock clk -min -100 $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs
