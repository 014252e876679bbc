# Sourced before clock tree synthesis and global routing. A unit laid out
# alone takes its inputs from ports whose earliest change comes before its own
# clock tree's insertion delay, so every flop that an input reaches directly
# needs hold buffers. Units with thousands of such ports need more buffers than
# the resizer's default share of the instances, so its limit is raised; the
# margins and checks are unchanged.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -max_buffer_percent 60 {*}$args
  }
}
