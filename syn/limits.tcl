# Design rule limits of the layout
# The flow sets these after the floorplan, so that the written constraints
# carry them into every later step: the placement and global route repairs,
# the sink clusters of the clock tree, and the sign-off.

# A RAM's address and data nets reach every macro row of its tiles, spread
# over hundreds of um, and without a fan-out limit the repair left some as one
# buffer driving over 600 pins. The libraries set none.
set_max_fanout 20 [current_design]

# The libraries limit the slew at every cell pin but not at a port. An output
# drives an input of the neighbouring unit, so it gets the cells' 320 ps.
set_max_transition 320 [all_outputs]
