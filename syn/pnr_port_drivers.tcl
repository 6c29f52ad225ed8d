# Layout step after global placement of a netlist with kept modules

# REGISTER-DRIVEN OUTPUTS
# An output port whose net a register pin drives straight gets a buffer after
# that pin, inside the register's module, placed in the middle of the port and
# the other pins of the net. With kept module ports such a net is also the
# module's own port, so the repairs can neither buffer nor split it, and a
# register with asynchronous set and reset comes in one size only. The repairs
# size the buffer, and buffer the wire from the register to it, which lies
# inside the module.
set port_buffer_cell BUFx2_ASAP7_75t_R
set block [ord::get_db_block]
set register_outputs [all_registers -output_pins]

# Middle of the bounding box of a port and its net's pins, in microns
proc port_net_middle {block port net driver} {
  set box [[$block findBTerm [get_full_name $port]] getBBox]
  set xs [list [expr {([$box xMin] + [$box xMax]) / 2}]]
  set ys [list [expr {([$box yMin] + [$box yMax]) / 2}]]
  foreach pin [get_pins -of_objects $net] {
    if {$pin eq $driver} {
      continue
    }
    lassign [[sta::sta_to_db_pin $pin] getAvgXY] found x y
    if {!$found} {
      lassign [[[sta::sta_to_db_pin $pin] getInst] getLocation] x y
    }
    lappend xs $x
    lappend ys $y
  }
  set xs [lsort -integer $xs]
  set ys [lsort -integer $ys]
  set units [$block getDbUnitsPerMicron]
  return [list [expr {([lindex $xs 0] + [lindex $xs end]) / 2.0 / $units}] \
      [expr {([lindex $ys 0] + [lindex $ys end]) / 2.0 / $units}]]
}

set port_buffers 0
foreach port [all_outputs] {
  set net [get_nets -of_objects $port]
  foreach driver [get_pins -of_objects $net -filter "direction == output"] {
    if {[lsearch -exact $register_outputs $driver] < 0} {
      continue
    }
    set location [port_net_middle $block $port $net $driver]
    set buffer [insert_buffer -net $net -buffer_cell $port_buffer_cell \
        -buffer_name port_drive -net_name port_drive -location $location]
    puts "Output [get_full_name $port]: [get_full_name $buffer] after\
        [get_full_name $driver] at $location"
    incr port_buffers
  }
}
puts "Buffered $port_buffers register-driven output(s)"
