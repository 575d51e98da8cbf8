# Raise the hold buffer limit of the flow's timing repair. Every data input reaches
# its flops with a 40 ps minimum delay against a clock tree of 100 to 170 ps, so
# most input bits need a chain of hold buffers, which the default limit of 20 %
# of the instances cuts short.
if { [info procs flow_repair_timing_helper] == "" } {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper { args } {
    flow_repair_timing_helper -max_buffer_percent $::env(CFE_HOLD_BUFFER_PERCENT) {*}$args
  }
}
