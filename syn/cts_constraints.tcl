# the constraints again, read as for a propagated clock, so that hold repair after the tree takes the
# hold uncertainty of a built tree; the later steps read the flow's own copy of the constraints,
# which keeps it
set ::clock_propagated 1

# this step is not given SDC_FILE, so the file beside this one is read
set syn_dir [file dirname [file normalize [info script]]]
read_sdc [file join $syn_dir lme_top.sdc]

source [file join $syn_dir hold_buffers.tcl]
