# static timing of a routed block at one corner, from its final netlist, constraints and parasitics
# environment: SIGNOFF_TOP, SIGNOFF_DIR (the flow's results), SIGNOFF_SDC, SIGNOFF_CORNER, SIGNOFF_LIBS
set top $::env(SIGNOFF_TOP)
set results $::env(SIGNOFF_DIR)
set corner $::env(SIGNOFF_CORNER)

# the corner named, so that the constraints take its own clock-tree figure
define_corners $corner
foreach lib $::env(SIGNOFF_LIBS) { read_liberty $lib }
read_verilog $results/6_final.v
link_design $top
set ::clock_propagated 1
read_sdc $::env(SIGNOFF_SDC)
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# internal times are in seconds
puts "setup $corner [format %.2f [expr {[sta::worst_slack_cmd max] * 1e12}]]"
puts "hold $corner [format %.2f [expr {[sta::worst_slack_cmd min] * 1e12}]]"
puts "tns setup $corner [format %.2f [expr {[sta::total_negative_slack_cmd max] * 1e12}]]"
puts "tns hold $corner [format %.2f [expr {[sta::total_negative_slack_cmd min] * 1e12}]]"
report_checks -path_delay min_max -format end -group_path_count 5
