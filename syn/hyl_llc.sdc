# Hauyne LLC timing constraints (ASAP7 units: ps)

set clock_period 2500

# Every port is registered on the far side, in the same clock domain. Inputs
# come from a register plus some wire, and outputs feed a register whose hold
# we cover with the negative minimum delay.
set input_delay_max 500
set input_delay_min 100
set output_delay_max 500
set output_delay_min -50

create_clock -name clk -period $clock_period [get_ports clk]

# Reset is synchronous and timed as data
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs

set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
