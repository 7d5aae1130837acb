# hold repair may add buffers past the flow's default share of the design, because the
# hold uncertainty asks for delay on many short register-to-register paths
if {[info commands repair_timing_flow] eq ""} {
  rename repair_timing repair_timing_flow
  proc repair_timing {args} {
    repair_timing_flow {*}$args -max_buffer_percent 80
    # hold buffers can load a net past its slew or capacitance limit, and no later step
    # repairs that, so the design is repaired again, as the flow does with its margins
    repair_design_helper
  }
}

# the router's own hooks, where tools/ has them, such as the port clock following the tree
set router_hooks [file join [file dirname [file normalize [info script]]] .. tools pnr_hooks.tcl]
if {[file exists $router_hooks]} {
  source $router_hooks
}
