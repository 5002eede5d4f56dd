# Finish hold repair on the global routes, then lift the macro margin.

# HOLD REPAIR
# The flow's repair stops at a cap of added buffers, which buf reaches in both the clock tree and
# the global route steps, so the repair runs once more without the cap and the nets it changes
# are routed again.
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing

# MACRO MARGIN
# Routing and the final report time the macros against the unit SDC alone.
unset_clock_uncertainty -hold [get_pins $::ask_macro_clock_pins]
puts "hold_repair.tcl: macro margin taken off [llength $::ask_macro_clock_pins] macro clock pins"
