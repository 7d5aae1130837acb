# times in ps, the unit of the ASAP7 standard-cell libraries
set clock_period 3125
set io_max [expr {$clock_period * 0.2}]
set io_min 20

create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 50 [get_clocks core_clk]

# every port but the clock, the reset included
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clk $inputs
set_input_delay -min $io_min -clock core_clk $inputs
set_output_delay -max $io_max -clock core_clk [all_outputs]
set_output_delay -min $io_min -clock core_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]
