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
