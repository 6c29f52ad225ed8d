# Worst slack per corner and unrouted nets of a finished layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/pnr_corners.rpt w]
foreach corner {WC BC} {
    puts $report "setup_ws $corner [format %.1f [worst_slack -max -corner $corner]]"
    puts $report "hold_ws $corner [format %.1f [worst_slack -min -corner $corner]]"
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $report "unrouted_nets $unrouted"
close $report
