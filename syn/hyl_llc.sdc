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

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs

set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Reset is synchronous, but before placement its net is one wire to every
# flop of the design, and only layout builds its buffer tree. We leave it out
# of the timing here so that its unbuffered fan-out does not stand in for the
# real paths. The layout run times it as data.
set_false_path -from [get_ports rst]
