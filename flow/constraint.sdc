# Unit constraints for layout, 400 MHz at the slow corner (ps, fF)

set clock_period 2500
set port_delay_max 500
set input_delay_min 50
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_transition 20 [get_clocks clk]

# Data ports
# The reset fans out to every register and has no buffer tree until
# placement, so it is left untimed here. reset_timing.tcl gives it the same
# port delays once the clock tree is built.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst}]]

set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Port loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
