# HOLD REPAIR
# A unit run sees its inputs 25 ps after the ideal edge (the -min input delay), while its own
# flip-flops and macros are clocked after the insertion delay of the unit's clock tree. Hold
# repair therefore buffers most input bits, more than the 20% of the instance count that
# repair_timing allows by default, and the flow stops at that cap. The flow's helper is called
# with the cap lifted and is otherwise unchanged.
if { [info procs flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper { args } {
    flow_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
