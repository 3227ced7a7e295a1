# Reset timing from the clock tree on
# Placement has buffered the reset by now, so it gets the delays of a port of
# the block. The saved constraints of a stage keep no Tcl variables, so the
# figures are read again from the set lines of the unit constraints.
set constraint_channel [open [file join [file dirname [info script]] constraint.sdc] r]
foreach line [split [read $constraint_channel] "\n"] {
  if {[regexp {^set (\w+) ([-0-9.]+)$} $line -> name value]} {
    set $name $value
  }
}
close $constraint_channel

set reset_port [get_ports rst]
set_input_delay -clock clk_io -max $block_port_delay $reset_port
set_input_delay -clock clk_io -min $input_delay_min $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
