# Synthesis and timing of one design unit or the top level for ASAP7 at the slow corner
# Words: top file-list output-folder sdc [parameter=value ...]
# SYNTH_THREADS in the environment sets the thread count (the netlist does not depend on it).
# SYNTH_KEEP names modules that keep their ports, each built where it stands.
lassign $argv top file_list out_dir sdc_file
set parameters [lrange $argv 4 end]
file mkdir $out_dir
if {[info exists ::env(SYNTH_THREADS)]} {
    set_thread_count $::env(SYNTH_THREADS)
}

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
    read_liberty $lib_dir/$lib
}

# FILE LIST
set includes {}
set sources {}
set list_handle [open $file_list]
foreach line [split [read $list_handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
        continue
    }
    if {[string match "+incdir+*" $line]} {
        lappend includes [string range $line 8 end]
    } else {
        lappend sources $line
    }
}
close $list_handle

set read_words [list -top $top -define ALP_CLKGATE_CELL]
foreach include $includes {
    lappend read_words -include $include
}
foreach parameter $parameters {
    lappend read_words -parameter $parameter
}
set_reset_inputs rst_n
read_rtl {*}$read_words {*}$sources
if {[info exists ::env(SYNTH_KEEP)] && [string trim $::env(SYNTH_KEEP)] ne ""} {
    set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP)
}
link_design $top
read_sdc $sdc_file
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# SYNTH_STAGES keeps the stage files that the equivalence check takes as hints
if {[info exists ::env(SYNTH_STAGES)]} {
    synthesize -effort medium -stages $::env(SYNTH_STAGES)
} else {
    synthesize -effort medium
}
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
report_results > $out_dir/results.rpt
report_checks -path_count 10 -format full > $out_dir/timing.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# SUMMARY
# Ideal-clock timing: the worst endpoint of report_checks and its startpoint
set wns [worst_slack -max]
set timing_handle [open $out_dir/timing.rpt]
set timing_text [read $timing_handle]
close $timing_handle
if {![regexp {Endpoint (\S+), slack (\S+)\s+Startpoint (\S+),} $timing_text -> wns_end - wns_start]} {
    error "timing.rpt: no worst path found"
}

# Layout estimate: the path of least slack over the kinds that report_estimate lists
set estimate_handle [open $out_dir/estimate.rpt]
set estimate_text [read $estimate_handle]
close $estimate_handle
set est_slack ""
foreach {- from to slack} [regexp -all -inline {Path from (\S+) to (\S+): [^\n]*slack (-?[0-9.]+)} $estimate_text] {
    if {$est_slack eq "" || $slack < $est_slack} {
        lassign [list $slack $from $to] est_slack est_start est_end
    }
}
if {$est_slack eq ""} {
    error "estimate.rpt: no path found"
}

set results_handle [open $out_dir/results.rpt]
set results_text [read $results_handle]
close $results_handle
if {![regexp {cells (\d+)} $results_text -> cells] || ![regexp {area ([0-9.]+)} $results_text -> area]} {
    error "results.rpt: no cell count or area"
}

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "parameters $parameters"
puts $summary "cells $cells"
puts $summary "area_um2 $area"
puts $summary "setup_worst_slack_ps $wns"
puts $summary "setup_worst_start $wns_start"
puts $summary "setup_worst_end $wns_end"
puts $summary "estimate_slack_ps $est_slack"
puts $summary "estimate_start $est_start"
puts $summary "estimate_end $est_end"
close $summary
puts "SYNTH $top setup_worst_slack_ps $wns"
puts "SYNTH $top estimate_slack_ps $est_slack"
