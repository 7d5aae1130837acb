# times in ps, the unit of the ASAP7 standard-cell libraries
set clock_period 3125
set io_max [expr {$clock_period * 0.2}]
set io_min 20

# clock-tree insertion delay of each laid-out block, slow (WC) and fast (BC) corner
# the latest clock arrival at a register or macro, as the layout flow reports it after clock-tree synthesis (4_1_cts.log of make pnr)
array set tree_delay {
  lme_regs {WC 109.9 BC 70.6}
  lme_freelist {WC 150.8 BC 88.1}
  lme_journal {WC 286.9 BC 172.4}
  lme_seq {WC 259.2 BC 156.2}
}

# blocks that synthesis also runs at full size, whose figures are those of the reduced
# layout: only layout and sign-off take them, and synthesis keeps their ports on core_clk
array set reduced_tree_delay {
  lme_match {WC 580.0 BC 349.1}
  lme_top {WC 728.2 BC 485.2}
}
if {[info exists ::env(DESIGN_NAME)] || [info exists ::env(SIGNOFF_TOP)]} {
  array set tree_delay [array get reduced_tree_delay]
}

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# the design is a name in the timer and an object in synthesis
set top [current_design]
catch {set top [get_name $top]}

# ports of a block with a measured clock tree are timed against a virtual clock that
# arrives as late as the block's own tree, because inside the chip they come from flops
# on that tree (a source latency, which the switch to the propagated clock keeps)
set port_clock core_clk
if {[info exists tree_delay($top)]} {
  array set delay $tree_delay($top)
  set scenes {}
  catch {set scenes [get_scenes]}
  if {[llength $scenes] == 1 && [info exists delay($scenes)]} {
    set early $delay($scenes)
    set late $delay($scenes)
  } else {
    # both corners in one run: the earlier figure for hold, the later for setup
    set early [expr {min($delay(WC), $delay(BC))}]
    set late [expr {max($delay(WC), $delay(BC))}]
  }
  create_clock -name io_clk -period $clock_period
  set_clock_latency -source -early $early [get_clocks io_clk]
  set_clock_latency -source -late $late [get_clocks io_clk]
  # before the clock tree exists the registers see it as ideal latency
  set_clock_latency $late [get_clocks core_clk]
  set port_clock io_clk
}

# while the clock is ideal, the hold uncertainty also covers the skew of the tree still to be built.
# from clock-tree synthesis on the clock is propagated and its skew is timed, so the hold uncertainty
# then covers only jitter and variation (the layout's hook before clock-tree synthesis and sign-off
# read this file with clock_propagated set)
set clock_propagated [expr {[info exists ::clock_propagated] && $::clock_propagated}]
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold [expr {$clock_propagated ? 20 : 50}] [all_clocks]

# every port but the clock, the reset included
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock $port_clock $inputs
set_input_delay -min $io_min -clock $port_clock $inputs
set_output_delay -max $io_max -clock $port_clock [all_outputs]
set_output_delay -min $io_min -clock $port_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]
