# Fan-out limit for the repair of the placed design
# A RAM's address and data nets reach every macro row of its tiles, spread
# over hundreds of um, and without a fan-out limit the repair left some as one
# buffer driving over 600 pins.
set_max_fanout 20 [current_design]
