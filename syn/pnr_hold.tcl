# The flow's repair_timing stops after adding 20% of the design in buffers.
# A unit output to another unit must hold for 59 ps after the clock at its
# reference register, a chip output for 100 ps after the clock input, and the
# repair adds 50 ps to each, so a unit whose outputs come
# straight from flip-flops (il_ctl) needs a hold buffer on each, more than
# that limit, and the limit is raised for the repairs after clock tree
# synthesis and global routing.
#
# The platform leaves out its hold buffers (HB1xp67 to HB4xp67) with the
# other fractional cells, so hold was repaired with BUFx2 alone, 11 ps a cell
# at BC. The chip ports of il_ctl, whose APB4 fields pass straight through to
# il_mon and il_ro_buf, then took il_ctl past 100% new buffers after the
# clock tree. The repairs may use the hold buffers, up to 38 ps a cell.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    set hold_buffers [get_lib_cells */HB*xp67_ASAP7_75t_*]
    if {[llength $hold_buffers] == 0} {
      error "no hold buffer cells HB*xp67 in the libraries"
    }
    unset_dont_use $hold_buffers
    flow_repair_timing_helper -max_buffer_percent 100 {*}$args
    set_dont_use $hold_buffers
  }
}

# The detailed placement after clock tree synthesis and each repair may move
# a cell as far as that of the placement step (IL_MAX_DISPLACEMENT), because
# clock nets repaired for length get buffers above the macros of il_ro_buf
# (DPL-0036 on three buffers in clock tree synthesis).
if {[info commands flow_detailed_placement] eq ""} {
  rename detailed_placement flow_detailed_placement
  proc detailed_placement {args} {
    if {"-max_displacement" ni $args} {
      set args [concat -max_displacement $::env(IL_MAX_DISPLACEMENT) $args]
    }
    flow_detailed_placement {*}$args
  }
}
