# Hold repair capacity

# Let timing repair insert hold buffers up to half the instance count. The
# flow stops at a fifth, and a unit whose input ports feed hundreds of flops
# straight from the port needs a hold buffer on nearly every one of them.
rename repair_timing_helper dmp_flow_repair_timing_helper
proc repair_timing_helper {args} {
  dmp_flow_repair_timing_helper {*}$args -max_buffer_percent 50
}
