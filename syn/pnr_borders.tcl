# Timing report of every unit port of a top level whose units were kept as modules
# Environment: BORDER_NETLIST, BORDER_SDC, BORDER_REPORT, LIB_FILES (slow corner)
foreach lib $::env(LIB_FILES) {
    read_liberty $lib
}
read_verilog $::env(BORDER_NETLIST)
link_design -hier alp_top
read_sdc $::env(BORDER_SDC)

set report [open $::env(BORDER_REPORT) w]

# NET SOURCES
# The pin that drives a net, with its kind: port for a top-level input, unit
# for a unit output, const for a tie cell, cell for other top-level logic and
# none when undriven. A buffer or inverter that synthesis put at the top level
# between two units is passed back to what drives it.
proc net_source {net} {
    if {[llength $net] == 0} {
        return {none -}
    }
    for {set hops 0} {$hops < 8} {incr hops} {
        foreach port [get_ports -quiet -of_objects $net] {
            if {[get_property $port direction] eq "input"} {
                return [list port [get_full_name $port]]
            }
        }
        set source {}
        foreach other [get_pins -quiet -of_objects $net] {
            if {[get_property $other direction] eq "output"} {
                set source $other
            }
        }
        if {$source eq ""} {
            return {none -}
        }
        set owner [get_cells -of_objects $source]
        if {[get_property $owner is_hierarchical]} {
            return [list unit [get_full_name $source]]
        }
        set inputs [get_pins -of_objects $owner -filter "direction == input"]
        if {[llength $inputs] == 0} {
            return [list const [get_full_name $source]]
        }
        if {[llength $inputs] != 1} {
            return [list cell [get_full_name $source]]
        }
        set net [get_nets -quiet -of_objects [lindex $inputs 0]]
    }
    return [list cell [get_full_name $source]]
}

# The top-level output port that a unit output reaches through top-level
# buffers and inverters, or - when it reaches none
proc net_outer_port {net} {
    set nets [list $net]
    for {set hops 0} {$hops < 8 && [llength $nets] != 0} {incr hops} {
        set next {}
        foreach net $nets {
            foreach port [get_ports -quiet -of_objects $net] {
                if {[get_property $port direction] eq "output"} {
                    return [get_full_name $port]
                }
            }
            foreach other [get_pins -quiet -of_objects $net] {
                if {[get_property $other direction] ne "input"} {
                    continue
                }
                set owner [get_cells -of_objects $other]
                if {[get_property $owner is_hierarchical]} {
                    continue
                }
                set inputs [get_pins -of_objects $owner -filter "direction == input"]
                if {[llength $inputs] == 1} {
                    foreach output [get_pins -of_objects $owner -filter "direction == output"] {
                        lappend next [get_nets -quiet -of_objects $output]
                    }
                }
            }
        }
        set nets $next
    }
    return -
}

# Unit outputs in the fan-in of top-level logic, searched through top-level
# cells only. The search stops at 512 cells and then names the pin overflow.
proc glue_sources {cell} {
    set visited [dict create [get_full_name $cell] 1]
    set queue [list $cell]
    set found {}
    while {[llength $queue] != 0} {
        set cell [lindex $queue 0]
        set queue [lrange $queue 1 end]
        foreach input [get_pins -of_objects $cell -filter "direction == input"] {
            set net [get_nets -quiet -of_objects $input]
            if {[llength $net] == 0} {
                continue
            }
            foreach other [get_pins -quiet -of_objects $net] {
                if {[get_property $other direction] ne "output"} {
                    continue
                }
                set owner [get_cells -of_objects $other]
                if {[get_property $owner is_hierarchical]} {
                    lappend found [get_full_name $other]
                } elseif {![dict exists $visited [get_full_name $owner]]} {
                    if {[dict size $visited] >= 512} {
                        return [concat $found overflow]
                    }
                    dict set visited [get_full_name $owner] 1
                    lappend queue $owner
                }
            }
        }
    }
    return [lsort -unique $found]
}

# PORTS OF EACH UNIT
# Each unit pin gets a PORT line: instance, module, pin, direction, kind,
# driver and the top-level port on its net. An output has the kind port when
# it reaches a top-level port and unit otherwise. An input has the kind of
# its source, so an input that another unit drives is a unit input even when
# the net also reaches a top-level output. An input that another unit drives
# is followed by the worst path through it, with the cell that drives it and
# the cells that the path's endpoint register feeds back into. An input
# driven by top-level logic is followed by the unit outputs that feed that
# logic.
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
        if {$direction eq "output"} {
            set outer [expr {[llength $net] == 0 ? "-" : [net_outer_port $net]}]
            set kind [expr {$outer eq "-" ? "unit" : "port"}]
            set driver $instance/$name
        } else {
            lassign [net_source $net] kind driver
            set outer [expr {$kind eq "unit" ? [net_outer_port $net] : "-"}]
        }
        puts $report "PORT $instance $module $name $direction $kind $driver $outer"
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
        } elseif {$direction eq "input" && $kind eq "cell"} {
            set cell [get_cells -of_objects [get_pins $driver]]
            puts $report "GLUE_SOURCES [join [glue_sources $cell]]"
        }
    }
}
close $report
