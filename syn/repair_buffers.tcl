# Buffer limit of timing repair

# Raise the limit on inserted buffers from a fifth of the instance count to the whole of it.
# Every input port carries 20 ps of minimum delay against a clock tree of about 380 ps at WC, so
# hold repair needs many buffers on each input bit and stops at the default limit.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
