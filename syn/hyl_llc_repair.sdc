# Design rules of the fan-out repair run. Synthesis then buffers wide and
# slow nets as layout repair would, so its slack can be held against the
# first run's. The 320 ps limit is the cell library's own maximum transition.
set_max_fanout 16 [current_design]
set_max_transition 320 [current_design]
