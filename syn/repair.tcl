# Hold repair of a unit laid out alone pads nearly every input bit, because its
# inputs may change before its own clock edge by the skew between unit trees.
# That takes more buffers than the flow's default share of the instance count.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
