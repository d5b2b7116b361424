# Buffer limit of timing repair

# Raise the limit on inserted buffers from a fifth of the instance count to the whole of it.
# A small unit with wide input ports can need more hold buffers than the default allows, and
# repair then stops in the clock tree step (hd_out did under the earlier port constraints).
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
