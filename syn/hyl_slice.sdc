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

# The far registers sit on the same clock tree as the slice's own, so each
# port delay counts from the clock at a leaf of that tree (the clock pin of
# the netlist's first register) rather than at the clock port. The leaf's
# arrival follows the built tree at each corner. Before the tree is built it
# is the ideal clock, as before. Timed from the pin, every input would be
# padded for hold by the whole insertion delay, and the padding would stay
# in its setup path.
create_clock -name clk -period $clock_period [get_ports clk]
set clock_leaf [lindex [all_registers -clock_pins] 0]

# Reset is synchronous and timed as data
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk -reference_pin $clock_leaf $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $clock_leaf $data_inputs

set_output_delay -max $output_delay_max -clock clk -reference_pin $clock_leaf [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $clock_leaf [all_outputs]
