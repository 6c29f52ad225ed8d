# Timing report of every unit port of a top level whose units were kept as modules
# Environment: BORDER_NETLIST, BORDER_SDC, BORDER_REPORT, LIB_FILES (slow corner)
foreach lib $::env(LIB_FILES) {
    read_liberty $lib
}
read_verilog $::env(BORDER_NETLIST)
link_design -hier alp_top
read_sdc $::env(BORDER_SDC)

set report [open $::env(BORDER_REPORT) w]

# PORTS OF EACH UNIT
# Each unit pin gets a PORT line: instance, module, pin, direction, and the
# kind of its top-level net: port for a net with a top-level port, else
# unit when a unit output drives it, const for a tie cell, cell for
# top-level logic and none when undriven. An input driven by another unit is followed by the worst path
# through it, with the cell that drives it and the cells that the
# path's endpoint register feeds back into.
foreach unit [get_cells u_*] {
    set instance [get_full_name $unit]
    set module [regsub {(__|\$).*} [get_property $unit ref_name] ""]
    foreach pin [get_pins $instance/*] {
        set name [string range [get_full_name $pin] [string length $instance/] end]
        if {[regexp {^(clk|rst_n)$} $name]} {
            continue
        }
        set direction [get_property $pin direction]
        set net [get_nets -quiet -of_objects $pin]
        set kind none
        set driver -
        if {$direction eq "output"} {
            set kind [expr {[llength [get_ports -quiet -of_objects $net]] != 0 ? "port" : "unit"}]
            set driver $instance/$name
        } elseif {[llength $net] != 0} {
            if {[llength [get_ports -quiet -of_objects $net]] != 0} {
                set kind port
            }
            foreach other [get_pins -quiet -of_objects $net] {
                if {[get_property $other direction] ne "output" || $other eq $pin} {
                    continue
                }
                set driver [get_full_name $other]
                if {$kind eq "port"} {
                    continue
                }
                set owner [get_cells -of_objects $other]
                if {[get_property $owner is_hierarchical]} {
                    set kind unit
                } elseif {[llength [get_pins -of_objects $owner -filter "direction == input"]] == 0} {
                    set kind const
                } else {
                    set kind cell
                }
            }
        }
        # A buffer or inverter that synthesis put at the top level between two
        # units is passed back to the unit that drives it
        set hops 0
        while {$kind eq "cell" && $hops < 8} {
            set inputs [get_pins -of_objects $owner -filter "direction == input"]
            if {[llength $inputs] != 1} {
                break
            }
            set upper [get_nets -quiet -of_objects [lindex $inputs 0]]
            if {[llength [get_ports -quiet -of_objects $upper]] != 0} {
                set kind port
                break
            }
            foreach other [get_pins -quiet -of_objects $upper] {
                if {[get_property $other direction] eq "output"} {
                    set driver [get_full_name $other]
                    set owner [get_cells -of_objects $other]
                    set kind [expr {[get_property $owner is_hierarchical] ? "unit" : "cell"}]
                }
            }
            incr hops
        }
        puts $report "PORT $instance $module $name $direction $kind $driver"
        if {$direction eq "input" && $kind eq "unit"} {
            set cell [lindex [get_fanin -to [get_pins $driver] -flat -only_cells -levels 1] 0]
            puts $report "DRIVER_CELL [expr {$cell eq "" ? "-" : [get_full_name $cell]}]"
            sta::redirect_string_begin
            report_checks -through $pin -format full -digits 1
            puts $report [sta::redirect_string_end]
            # Cells that the endpoint register of that path feeds within two
            # levels: a gate among them that also drives the register's data
            # input is the register's own hold mux
            set holds {}
            foreach path_end [find_timing_paths -through $pin] {
                set register [get_cells -of_objects [get_property $path_end endpoint]]
                set outputs [get_pins -of_objects $register -filter "direction == output"]
                foreach cell [get_fanout -from $outputs -flat -only_cells -levels 2] {
                    lappend holds [get_full_name $cell]
                }
            }
            puts $report "HOLD_GATES [join $holds]"
            puts $report "END_PORT"
        }
    }
}
close $report
