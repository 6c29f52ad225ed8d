# Layout hook of a netlist with kept modules, sourced before synthesis reads
# the netlist into the database and again before the floorplan.

# Kept modules keep their ports: buffers, clock trees and new logic stay on
# one side of each port.
set_opt_config -keep_module_ports 1

# The floorplan's eliminate_dead_logic removes the logic behind an output that
# no other module reads and leaves the output undriven, so that the module
# could no longer be proved against its RTL. The step is skipped.
if {[llength [info commands eliminate_dead_logic]] && ![llength [info commands skipped_eliminate_dead_logic]]} {
    rename eliminate_dead_logic skipped_eliminate_dead_logic
    proc eliminate_dead_logic {args} {
        puts "eliminate_dead_logic: skipped, the modules of the netlist keep their logic and ports"
    }
}
