# hold repair may add buffers past the flow's default share of the design, because the
# 50 ps hold uncertainty asks for delay on most short register-to-register paths
if {[info commands repair_timing_flow] eq ""} {
  rename repair_timing repair_timing_flow
  proc repair_timing {args} {
    repair_timing_flow {*}$args -max_buffer_percent 80
  }
}
