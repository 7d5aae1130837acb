# the constraints again, read as for a propagated clock, so that hold repair after the tree and every
# later step take the hold uncertainty of a built tree (the steps after this one read the flow's own
# copy of the constraints, which keeps it); the step does not pass SDC_FILE on, so the file beside
# this one is read
set ::clock_propagated 1
set syn_dir [file dirname [file normalize [info script]]]
read_sdc [file join $syn_dir lme_top.sdc]

source [file join $syn_dir hold_buffers.tcl]
