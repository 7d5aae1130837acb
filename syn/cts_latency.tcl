# clock-tree insertion delay at each corner, the figure behind the port clock of syn/lme_top.sdc
foreach scene [get_scenes] {
  set name $scene
  catch {set name [get_name $scene]}
  puts "clock tree latency $name"
  report_clock_latency -clocks core_clk -scenes $scene -digits 1
}
