# Raise the hold buffer limit of the flow's timing repair. A unit without a
# clock tree figure in the SDC keeps a 40 ps minimum input delay against a tree
# of 100 ps or more, so most of its input bits need a chain of hold buffers,
# which the default limit of 20 % of the instances cuts short.
if { [info procs flow_repair_timing_helper] == "" } {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper { args } {
    flow_repair_timing_helper -max_buffer_percent $::env(CFE_HOLD_BUFFER_PERCENT) {*}$args
  }
}
