# gatesyn script: gatesyn tools/synth.tcl TOP OUTDIR SDC PLATFORM_DIR [-GNAME=VALUE ..] [-f LIST | FILE | -y DIR ..]
lassign $argv top out sdc platform
set words [lrange $argv 4 end]

# file lists
set params {}
set files {}
set dirs {}
proc take_words {list_words} {
  global params files dirs
  for {set i 0} {$i < [llength $list_words]} {incr i} {
    set word [lindex $list_words $i]
    switch -glob -- $word {
      -f {
        incr i
        set handle [open [lindex $list_words $i]]
        set text [regsub -all -line {(#|//).*$} [read $handle] ""]
        close $handle
        take_words $text
      }
      -y {
        incr i
        lappend dirs [lindex $list_words $i]
      }
      -G* {
        lappend params [string range $word 2 end]
      }
      +libext+* {}
      default {
        lappend files $word
      }
    }
  }
}
take_words $words

# slow corner, standard cells first because the first library sets the time unit (ps)
set nldm $platform/lib/NLDM
set libs [list \
  $nldm/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $nldm/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $nldm/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $nldm/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set libs [concat $libs [lsort [glob $nldm/fakeram7_*.lib $nldm/fakeregfile_*.lib]]]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library [concat $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  [lsort [glob $platform/lef/fakeram7_*.lef $platform/lef/fakeregfile_*.lef]]]

set read_options [list -top $top]
foreach param $params { lappend read_options -parameter $param }
foreach dir $dirs { lappend read_options -library_dir $dir }
# kept units stay modules with the ports of their text, each built in place with the
# times of the whole design, so that each can be proved alone against its own RTL
set keep {}
if {[info exists ::env(SYNTH_KEEP)]} { set keep [string trim $::env(SYNTH_KEEP)] }
if {$keep ne ""} { set_keep_hierarchy -in_place {*}$keep }

read_rtl {*}$read_options $files
set_reset_inputs i_rst_n
# a unit's reference keeps every macro of its text, so with kept units the netlist keeps unread
# ones too (lme_pretrade at reduced size lost a payload ring macro, which left its proof without an answer)
set rules [list -same_polarity]
if {$keep ne ""} { lappend rules -keep_macros }
set_design_rules {*}$rules
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 8}]
read_sdc $sdc

file delete -force $out/stages
# kept units are proved without hints, because the stages are of the whole design, so their
# synthesis leaves out the rewrites that are hardest to prove (lme_pretrade at reduced size was
# proved in 2 minutes this way, and had no answer after 9 minutes without it)
set build_options [list -stages $out/stages]
if {$keep ne ""} { lappend build_options -provable }
synthesize {*}$build_options
write_netlist $out/$top.v
write_reference -findings $out/ref/$top.ref.found $out/ref/$top.ref.v

# reports, each behind its own heading so that the caller can check them all
set report $out/report.txt
proc section {title} {
  global report
  set handle [open $report a]
  puts $handle "== $title"
  close $handle
}
file delete -force $report
section results
report_results >> $report
section "worst slack"
report_worst_slack -max >> $report
section cells
report_cell_usage -flat >> $report
section estimate
report_estimate -path_count 4 >> $report
section paths
report_checks -path_count 5 -format end >> $report
report_checks >> $report
section end
