# Slew and load repair after the timing repair of global routing
# The flow repairs slew and capacitance before it repairs timing. The setup
# repair then sizes cells down and rebuilds logic with no eye on slew, and in
# cpg_acqpost it left 36 pins over their limit (729 ps at worst). We repair
# them once more on the global routes and route the changed nets again.
global_route -start_incremental
repair_design_helper
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
