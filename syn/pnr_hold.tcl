# The flow's repair_timing stops after adding 20% of the design in buffers.
# Every unit output must hold for 59 ps after the clock at its reference
# register, and 50 ps more in the repair, so a unit whose outputs come
# straight from flip-flops (il_ctl) needs a hold buffer on each, more than
# that limit, and the limit is raised for the repairs after clock tree
# synthesis and global routing.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -max_buffer_percent 100 {*}$args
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
