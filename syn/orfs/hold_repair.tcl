# Hook of the flow's clock tree and global route steps (PRE_CTS_TCL,
# PRE_GLOBAL_ROUTE_TCL): the flow's timing repair with a higher limit on
# the buffers it may insert, NH_HOLD_BUFFER_PERCENT of the instances (the
# tool's default is 20%). The minimum input delay of 0 ps (a registered
# neighbour whose clock is taken as ideal) against the propagated clock of
# the unit's own tree leaves each port-to-flop path short by about the
# tree's insertion delay, and a unit with many registered inputs needs
# more hold buffers than the default allows.
if {[info procs nh_repair_timing_flow] eq ""} {
  rename repair_timing_helper nh_repair_timing_flow
  proc repair_timing_helper {args} {
    nh_repair_timing_flow {*}$args -max_buffer_percent $::env(NH_HOLD_BUFFER_PERCENT)
  }
}
