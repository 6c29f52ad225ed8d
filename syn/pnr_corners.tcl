# Worst slack and clock skew per corner, unrouted nets and the reset's
# recovery and removal of a finished layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/pnr_corners.rpt w]
foreach corner {WC BC} {
    puts $report "setup_ws $corner [format %.1f [worst_slack -max -corner $corner]]"
    puts $report "hold_ws $corner [format %.1f [worst_slack -min -corner $corner]]"
}

# Clock skew per corner
# The skew report adds the clock uncertainty to the latency difference of
# the worst pair, so the uncertainty is taken off to give the tree's own
# skew. A report without both lines writes nothing, and the table then
# fails the run.
foreach corner {WC BC} {
    foreach check {setup hold} {
        sta::redirect_string_begin
        report_clock_skew -corner $corner -$check -digits 1
        set skew_text [sta::redirect_string_end]
        if {[regexp {(-?[0-9.]+) clock uncertainty} $skew_text -> uncertainty]
            && [regexp {(-?[0-9.]+) (setup|hold) skew} $skew_text -> skew]} {
            puts $report "skew_$check $corner [format %.1f [expr {$skew - $uncertainty}]]"
        } else {
            puts "no $check skew at $corner in: $skew_text"
        }
    }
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

# Recovery and removal of the reset
# The layout takes the reset's false path back before clock tree synthesis.
# It is taken back here as well, so that a layout made without that step is
# still timed. Only paths that end in a recovery or removal check count, and
# a corner with none of them writes nothing, so the table fails.
unset_path_exceptions -from [get_ports rst_n]
foreach corner {WC BC} {
    foreach {check delay} {recovery max removal min} {
        set worst {}
        foreach path_end [find_timing_paths -from [get_ports rst_n] -path_delay $delay \
                              -corner $corner -group_path_count 10 -endpoint_path_count 1] {
            if {[$path_end check_role] ne $check} {
                continue
            }
            set slack [get_property $path_end slack]
            if {$worst eq {} || $slack < $worst} {
                set worst $slack
            }
        }
        if {$worst ne {}} {
            puts $report "${check}_ws $corner [format %.1f $worst]"
        } else {
            puts "no $check path from rst_n at $corner"
        }
    }
}
close $report
