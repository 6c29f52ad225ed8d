# Synthesis and timing of one design unit for ASAP7 at the slow corner
# Words: top file-list output-folder sdc [parameter=value ...]
lassign $argv top file_list out_dir sdc_file
set parameters [lrange $argv 4 end]
file mkdir $out_dir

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
link_design $top
read_sdc $sdc_file
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

synthesize -effort medium
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 10 -format full > $out_dir/timing.rpt
set wns [worst_slack -max]
set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "setup_worst_slack_ps $wns"
close $summary
puts "SYNTH $top setup_worst_slack_ps $wns"
