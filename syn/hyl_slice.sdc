# One slice on its own (ASAP7 units: ps)

set clock_period 2500

# In the full build every slice port meets a fabric, memory port or register
# block register across a short wire, so a fifth of the period is left for
# the far side on the late check. The early figures are the wire alone. The
# negative output minimum covers the far register's hold.
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min -50

create_clock -name clk -period $clock_period [get_ports clk]

# Reset is synchronous and timed as data
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs

set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
