# Layout step before the first global placement of a netlist with kept modules

# REGISTER-DRIVEN OUTPUTS
# An output port whose net a register pin drives straight gets a buffer after
# that pin, inside the register's module. With kept module ports the net of
# such a port is shared with the module's own port, so the repair can neither
# buffer it nor split it, and a register with asynchronous set and reset comes
# in one drive strength only. Without the buffer nothing could repair the slew
# and load of the wire to the port. The buffer is sized by the repairs.
set port_buffer_cell BUFx2_ASAP7_75t_R
set register_outputs [all_registers -output_pins]
set port_buffers 0
foreach port [all_outputs] {
  set net [get_nets -of_objects $port]
  foreach driver [get_pins -of_objects $net -filter "direction == output"] {
    if {[lsearch -exact $register_outputs $driver] < 0} {
      continue
    }
    set buffer [insert_buffer -net $net -buffer_cell $port_buffer_cell \
        -buffer_name port_drive -net_name port_drive]
    puts "Output [get_full_name $port]: [get_full_name $buffer] after [get_full_name $driver]"
    incr port_buffers
  }
}
puts "Buffered $port_buffers register-driven output(s)"
