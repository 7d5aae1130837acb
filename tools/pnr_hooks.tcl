# sourced by the layout's hooks before clock-tree synthesis and global routing

# the port clock's latency follows the block's own tree from here on, the soonest
# arrival early and the latest late, so that hold repair and routing see the tree
# that sign-off will see (laypnr keeps this in the .odb)
if {[llength [get_clocks -quiet io_clk]]} {
  align_virtual_clocks -follow -late_arrivals
}
