# Hold repair after global routing

# Repair hold once more on the global routes' parasitics, with room for as many
# buffers as it takes. The flow's own repair at this step stops at its cap on
# buffers, short of what a row store's write-data pins need at the fast corner.
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose

# Legalize the new buffers and route their nets
global_route -start_incremental
detailed_placement
global_route -end_incremental
check_placement -verbose
write_guides $::env(RESULTS_DIR)/route.guide
